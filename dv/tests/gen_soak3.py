# =============================================================================
# gen_soak3.py : HARQ, encoder and GF(32) corner cases
# =============================================================================

import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model.block import (DECODE_FAIL, DESC_INVALID, FRAME_LENGTH, FRAME_MISSING,  # noqa: E402
                         Descriptor, frame_beats)
from model.channel import make_frame  # noqa: E402
from model.harq import HarqStore, run_harq_job  # noqa: E402
from model.ratematch import buffer_length  # noqa: E402
from model.encode import run_encode_job  # noqa: E402
from gen_harq import (BACKGROUND, CPL_BASE, DEFAULT_TIMEOUT, GF32_SHORTENED,  # noqa: E402
                      IRQ_FATAL, NORMAL, REG_FRAME_TIMEOUT, REG_HARQ_CLEAR, REG_IRQ_STATUS,
                      REG_STATUS, SLVERR, URGENT, URGENT_MARGIN, alone, codeword, decode_time,
                      describe, encode_frame, encode_job, expect, harq_end, harq_job, harq_setup,
                      harq_status, load_code, long_job, noisy_frame, only, resetup, urgent_bound)
from gen_soak import random_staircase  # noqa: E402
from gen_soak2 import JobMaker, check_halt_end, settle  # noqa: E402


def ring_post(stim, desc, frame, q, ring=NORMAL):
    stim.post(desc, ring)
    stim.frame(desc, frame, q)


# =============================================================================
# One process across code changes
# =============================================================================

# Entries 0 and 1 share q = 4, Z = 16 and N = 96, entries 2 and 3 share
# q = 32, Z = 8 and N = 64, so a combine across each pair keeps the process
# contents although mb and the blocks differ
def change_codes():
    return {
        0: load_code("gf4_z16_mb2"),
        1: random_staircase(4, 16, 6, 1, 0x3C01),
        2: random_staircase(32, 8, 8, 2, 0x3C02),
        3: random_staircase(32, 8, 8, 3, 0x3C03),
        4: load_code("gf32_n928"),
        5: random_staircase(32, 32, 32, 6, 0x3C05),
        6: load_code("gf4_n3888"),
    }


# Entry, E, k0, S, P, nc, cap, Es/N0 of each frame on the process. Short
# frames leave most positions at the process vectors, and a cap of 1 keeps
# those vectors visible in the hard decisions.
CHANGE_PLAN = [
    (0, 64, 0, 0, 0, 2, 4, 4.0),
    (1, 12, 50, 0, 0, 2, 1, 4.0),
    (2, 20, 3, 0, 0, 1, 1, 9.0),
    (3, 10, 30, 0, 0, 2, 1, 9.0),
    (3, 40, 0, 5, 4, 1, 31, 10.0),
    (0, 8, 0, 0, 0, 2, 1, 4.0),
    (5, 300, 100, 0, 0, 2, 2, 11.0),
    (6, 600, 1000, 0, 0, 1, 1, 5.0),
    (5, 500, 0, 0, 0, 1, 2, 11.0),
    (5, 200, 500, 40, 30, 2, 1, 11.0),
    (4, 400, 0, GF32_SHORTENED, 0, 2, 1, 11.0),
    (4, 300, 200, GF32_SHORTENED, 20, 1, 31, 11.5),
    (6, 3888, 0, 0, 0, 2, 3, 6.0),
    (2, 64, 0, 0, 0, 1, 1, 8.0),
]


def test_harq_code_change(stim):
    if only(stim, "default"):
        return
    codes = change_codes()
    stim.setup(codes)
    store = HarqStore()
    rng = random.Random(0x3C00)
    slot = 2
    bystander = 7
    words = {}

    for number, (entry, e, k0, s, p, nc, cap, snr) in enumerate(CHANGE_PLAN):
        code = codes[entry]
        if (entry, s) not in words:
            words[(entry, s)] = codeword(code, rng, s)
        desc = Descriptor(tag=0x3C000001 + number, slot=slot, seq=(number + 1) % 16, code=entry,
                          e=e, k0=k0, s=s, p=p, nc=nc, cap=cap, et_disable=cap < 4,
                          harq_combine=number > 0)
        frame = noisy_frame(code, words[(entry, s)], snr, 0x3C00 + number, e, k0, s, p)
        proc = store.processes[slot]
        same = proc.valid and proc.q == code.q and proc.z == code.z and proc.n == code.n
        if number == 0:
            note = "first frame"
        elif same:
            note = "same q, Z and N, combines"
        else:
            note = "q, Z or N differs, harq_reset"
        harq_job(stim, store, desc, frame, note=note)

        # Other traffic between the frames of the process
        if number % 3 == 1:
            entry = rng.choice([0, 2, 4])
            other = codes[entry]
            s = GF32_SHORTENED if entry == 4 else 0
            other_desc = Descriptor(tag=0x3C100001 + number, slot=bystander,
                                    seq=(number + 3) % 16, code=entry,
                                    e=buffer_length(other, s, 0), s=s, nc=1, cap=4)
            harq_job(stim, store, other_desc,
                     noisy_frame(other, codeword(other, rng, s), 12.0, number, s=s),
                     note="other slot")
        stim.cmd("wait_cpl", stim.jobs)
        harq_status(stim, store)
    stim.check_counters()


# A noiseless word of code B fills the process, a zero word of code A with
# the same q and N but another Z replaces it, and a combining frame of one
# symbol on code B must then start from zero vectors with harq_reset set
SAME_N = [
    (4, (8, 12, 3), (16, 6, 2)),
    (32, (8, 8, 2), (16, 4, 2)),
    (32, (32, 4, 2), (16, 8, 3)),
]


def test_harq_same_n(stim):
    if only(stim, "default"):
        return
    codes = {}
    for number, (q, shape_a, shape_b) in enumerate(SAME_N):
        codes[2 * number] = random_staircase(q, *shape_a, 0x3A00 + 2 * number)
        codes[2 * number + 1] = random_staircase(q, *shape_b, 0x3A01 + 2 * number)
    stim.setup(codes)
    store = HarqStore()
    rng = random.Random(0x3A00)
    tag = 0x3A000001

    for number in range(len(SAME_N)):
        slot = number + 1
        first, second = codes[2 * number], codes[2 * number + 1]
        assert first.q == second.q and first.n == second.n and first.z != second.z
        steps = [
            (2 * number + 1, codeword(second, rng), second.n, False, "code B word, fresh"),
            (2 * number, [0] * first.n, first.n, False, "code A zero word, fresh"),
            (2 * number + 1, [0] * second.n, 1, True, "code B, one symbol, combines"),
        ]
        for seq, (entry, word, e, combining, note) in enumerate(steps):
            code = codes[entry]
            desc = Descriptor(tag=tag, slot=slot, seq=seq + 1, code=entry, e=e, nc=1, cap=1,
                              harq_combine=combining)
            result = harq_job(stim, store, desc, make_frame(code, word, e, 0, 0, 0), note=note)
            stim.cmd("wait_cpl", stim.jobs)
            tag += 1
        assert result.completion.harq_reset
    harq_status(stim, store)


# =============================================================================
# Jobs that leave the process untouched, and HARQ_CLEAR races
# =============================================================================

def test_harq_untouched(stim):
    if only(stim, "default"):
        return
    (small, team), store, rng = harq_setup(stim, 0x3D00, "gf4_z16_mb2", "gf4_n3888")
    slot = 4
    word = codeword(small, rng)

    def desc(number, combine=True, **fields):
        values = dict(tag=0x3D000001 + number, slot=slot, seq=number % 16, code=0, e=small.n,
                      nc=2, cap=1, et_disable=True, harq_combine=combine)
        values.update(fields)
        return Descriptor(**values)

    # First transmission makes the process valid
    harq_job(stim, store, desc(1, False), noisy_frame(small, word, 5.0, 1), note="first")
    stim.cmd("wait_cpl", stim.jobs)
    harq_status(stim, store)

    # A combining job whose frame never comes
    stim.wr(REG_FRAME_TIMEOUT, 2000)
    missing = desc(2)
    stim.post(missing, NORMAL)
    stim.expect_status(missing, FRAME_MISSING, "combining, no frame")
    stim.cmd("wait_cpl", stim.jobs)
    harq_status(stim, store)

    # A combining job refused for nc 3, whose frame is dropped
    invalid = desc(3, nc=3)
    result = harq_job(stim, store, invalid, noisy_frame(small, word, 5.0, 3),
                      note="nc 3, frame dropped")
    assert result.completion.status == DESC_INVALID
    stim.cmd("wait_cpl", stim.jobs)
    harq_status(stim, store)
    stim.wr(REG_FRAME_TIMEOUT, DEFAULT_TIMEOUT)

    # An older frame for the slot ahead of the combining frame is dropped
    late = desc(8, e=10, k0=20)
    stim.post(late, NORMAL)
    stim.cmd("wait", 100)
    stale = desc(5)
    stim.frame(stale, noisy_frame(small, [0] * small.n, 5.0, 5), small.q)
    frame = noisy_frame(small, word, 5.0, 8, e=10, k0=20)
    stim.frame(late, frame, small.q)
    result = harq_job(stim, store, late, frame, note="short frame on the first transmission",
                      send_frame=False)
    assert not result.completion.harq_reset
    stim.cmd("wait_cpl", stim.jobs)
    harq_status(stim, store)
    stim.cmd("expect_drop", 1)

    # Every other process made valid, slot 3 on the team code
    for other in (0, 1, 2, 3, 5, 6, 7):
        code, entry = (team, 1) if other == 3 else (small, 0)
        fresh = Descriptor(tag=0x3D100000 + other, slot=other, seq=1, code=entry, e=code.n,
                           nc=1, cap=2)
        harq_job(stim, store, fresh, noisy_frame(code, codeword(code, rng), 6.0, 20 + other),
                 note="fills the process")
    stim.cmd("wait_cpl", stim.jobs)
    harq_status(stim, store)

    # A clear mask that takes a held slot is refused as a whole
    held = Descriptor(tag=0x3D200001, slot=5, seq=2, code=0, e=small.n, nc=2, cap=4,
                      harq_combine=True)
    frame = noisy_frame(small, codeword(small, rng), 7.0, 30)
    stim.post(held, NORMAL)
    stim.cmd("wait", 100)
    stim.wr(REG_HARQ_CLEAR, 0x30, SLVERR)
    harq_status(stim, store)
    stim.frame(held, frame, small.q)
    harq_job(stim, store, held, frame, note="combines after the refused clear", send_frame=False)
    stim.cmd("wait_cpl", stim.jobs)

    # Both contexts hold cap-31 jobs, so the
    # combining job of slot 3 waits in its process and is loaded when context
    # 0 comes free. Clears of idle processes run across the end of the cap-31
    # decode, because the load starts at an edge the ports do not show.
    busy, busy_frame = long_job(team, 1, 0x3D300001, 0, 0x3D31, cap=31)
    harq_job(stim, store, busy, busy_frame, note="cap 31, early termination off")
    loaded, loaded_frame = long_job(team, 1, 0x3D300002, 1, 0x3D32, cap=31)
    harq_job(stim, store, loaded, loaded_frame, note="cap 31, early termination off")
    ready = Descriptor(tag=0x3D300003, slot=3, seq=2, code=1, e=300, k0=1000, nc=2, cap=1,
                       et_disable=True, harq_combine=True)
    result = harq_job(stim, store, ready,
                      noisy_frame(team, codeword(team, rng), 6.0, 40, e=300, k0=1000),
                      note="combines, loaded from its process while clears run")
    assert not result.completion.harq_reset
    stim.cmd("measure", f"{busy.tag:08X}", "cap31_decode_clears")
    stim.cmd("wait", decode_time(team, 31) // 2)
    for number in range(200):
        if number % 3 == 0:
            stim.wr(REG_HARQ_CLEAR, 1 << 3, SLVERR)
        else:
            target = [2, 6, 7, 4, 5][number % 5]
            stim.wr(REG_HARQ_CLEAR, 1 << target)
            store.clear(1 << target)
        stim.cmd("wait", 5)
    harq_end(stim, store)


# =============================================================================
# Six ready processes and urgent arrivals
# =============================================================================

def test_harq_all_ready(stim):
    if only(stim, "default"):
        return
    (team, small), store, rng = harq_setup(stim, 0x3E00, "gf4_n3888", "gf4_z16_mb2")
    limit = decode_time(team, 31) + URGENT_MARGIN
    own = decode_time(small, 1)

    # Partial first transmissions on slots 1 and 3, combined later
    words = {}
    for slot in (1, 3):
        words[slot] = codeword(small, rng)
        first = Descriptor(tag=0x3E000010 + slot, slot=slot, seq=1, code=1, e=24, k0=slot * 8,
                           nc=2, cap=2)
        harq_job(stim, store, first, noisy_frame(small, words[slot], 4.0, slot, e=24,
                                                 k0=slot * 8), note="partial first")
        stim.cmd("wait_cpl", stim.jobs)
    harq_status(stim, store)
    stim.cmd("order")

    jobs = {}

    def queue(name, desc, code, frame, ring, note):
        result = run_harq_job(desc, code, True, frame, stim.offset, store, stim.build)
        describe(stim, desc, result, note)
        ring_post(stim, desc, frame, code.q, ring)
        jobs[name] = result

    # A decodes to cap 31, B is loaded into context 1, C to F find no context
    busy, frame = long_job(team, 0, 0x3E000001, 0, 0x3E01, cap=31)
    queue("A", busy, team, frame, NORMAL, "cap 31, decodes first")
    plan = [("B", 1, NORMAL, True), ("C", 2, BACKGROUND, False), ("D", 3, NORMAL, True),
            ("E", 4, BACKGROUND, False), ("F", 5, NORMAL, False)]
    for number, (name, slot, ring, combine) in enumerate(plan):
        word = words.get(slot) or codeword(small, rng)
        desc = Descriptor(tag=0x3E000002 + number, slot=slot, seq=2, code=1, e=40,
                          k0=(13 * slot) % small.n, nc=2, cap=3, harq_combine=combine)
        queue(name, desc, small, noisy_frame(small, word, 4.5, 0x3E10 + slot, e=40, k0=desc.k0),
              ring, "combines" if combine else "fresh")
    stim.cmd("wait", 600)

    # U1 preempts B, U2 finds both contexts taken by A and U1
    urgent = []
    for number, slot in enumerate((6, 7)):
        desc = Descriptor(tag=0x3E000020 + number, slot=slot, seq=3, code=1, e=small.n, nc=1,
                          cap=1)
        frame = make_frame(small, codeword(small, rng), small.n, 0, 0, 0)
        queue(f"U{number + 1}", desc, small, frame, URGENT, "urgent")
        urgent.append(desc)
        stim.cmd("wait", 150)
    stim.cmd("wait", 150)
    harq_status(stim, store, ready=0xBE)

    # One decoder serves them: urgent first, then by class in ready order.
    # B became ready when it was preempted, after F.
    for name in ["A", "U1", "U2", "D", "F", "B", "C", "E"]:
        expect(stim, jobs[name])
    urgent_bound(stim, urgent[0].tag, limit, own, "first urgent")
    harq_end(stim, store)


# =============================================================================
# Codes of equal N on one process
# =============================================================================

# Entries 0 and 1 differ only in q (Z 16, N 96), as do entries 2 and 3 (Z 8,
# N 96) and entries 4 and 5 (Z 8, N 32)
def equal_n_codes():
    return {
        0: load_code("gf4_z16_mb2"),
        1: random_staircase(32, 16, 6, 2, 0x3901),
        2: random_staircase(32, 8, 12, 2, 0x3902),
        3: random_staircase(4, 8, 12, 3, 0x3903),
        4: load_code("gf4_z8_mb1"),
        5: random_staircase(32, 8, 4, 2, 0x3905),
    }


def process_note(store, slot, code, combine):
    proc = store.processes[slot]
    if not combine:
        return "fresh"
    if not proc.valid:
        return "process invalid"
    held = f"process holds q {proc.q} Z {proc.z} N {proc.n}"
    if (proc.q, proc.z, proc.n) == (code.q, code.z, code.n):
        return held + ", combines"
    return held + ", frame of another code"


def short_job(stim, store, rng, tag, slot, seq, entry, e, **fields):
    """Noiseless frame of a new word at cap 1. The positions it does not
    carry keep their start vectors, so the packet shows which it took."""
    code = stim.codes[entry][0]
    values = dict(tag=tag, slot=slot, seq=seq, code=entry, e=e, k0=rng.randrange(code.n),
                  nc=1, cap=1, et_disable=True, harq_combine=True)
    values.update(fields)
    desc = Descriptor(**values)
    frame = make_frame(code, codeword(code, rng), e, desc.k0, 0, 0)
    return desc, frame, process_note(store, slot, code, desc.harq_combine)


# Entry and E of each frame on four processes, None for the whole buffer.
# Each process moves across q at equal N, and slots 2 and 3 also across Z.
Q_CHAINS = {
    1: [(0, None), (1, 6), (1, 6), (0, 8)],
    2: [(1, None), (0, 8), (3, 8), (3, 8)],
    3: [(2, None), (3, 8), (2, 6), (1, 6)],
    4: [(4, None), (5, 4), (5, 4), (4, 6)],
}


def test_harq_q_same_n(stim):
    if only(stim, "default"):
        return
    codes = equal_n_codes()
    stim.setup(codes)
    store = HarqStore()
    rng = random.Random(0x3900)
    tag = 0x39000001
    seq = dict.fromkeys(Q_CHAINS, 0)

    def step(slot, entry, e, combine):
        nonlocal tag
        code = codes[entry]
        seq[slot] += 1
        if combine:
            desc, frame, note = short_job(stim, store, rng, tag, slot, seq[slot], entry, e)
        else:
            desc = Descriptor(tag=tag, slot=slot, seq=seq[slot], code=entry, e=code.n, nc=2,
                              cap=4)
            frame = make_frame(code, codeword(code, rng), code.n, 0, 0, 0)
            note = "fresh, noiseless"
        tag += 1
        return harq_job(stim, store, desc, frame, note=note)

    # The frames of one round go back to back, mixing q on the stream
    for number in range(4):
        for slot, chain in Q_CHAINS.items():
            entry, e = chain[number]
            step(slot, entry, e, number > 0)
        stim.cmd("wait_cpl", stim.jobs)
        harq_status(stim, store)
    stim.check_counters()


# =============================================================================
# Combining after jobs that fail, are refused, time out or end in a halt
# =============================================================================

def setup_three_codes(stim):
    """Program the small GF(4) code, a GF(4) staircase and a GF(32) one."""
    codes = {0: load_code("gf4_z16_mb2"), 1: random_staircase(4, 8, 12, 3, 0x3903),
             2: random_staircase(32, 16, 6, 2, 0x3901)}
    stim.setup(codes)
    return codes


def test_harq_error_ends(stim):
    if only(stim, "default"):
        return
    codes = setup_three_codes(stim)
    small = codes[0]
    store = HarqStore()
    rng = random.Random(0x3800)
    slot = 4
    tag = 0x38000000

    def next_tag():
        nonlocal tag
        tag += 1
        return tag

    def short(seq, entry, e=8, **fields):
        return short_job(stim, store, rng, next_tag(), slot, seq, entry, e, **fields)

    def run(seq, entry, note_extra="", **fields):
        desc, frame, note = short(seq, entry, **fields)
        result = harq_job(stim, store, desc, frame, note=f"{note}{note_extra}")
        stim.cmd("wait_cpl", stim.jobs)
        harq_status(stim, store)
        return result

    def missing(seq, entry, note):
        desc = Descriptor(tag=next_tag(), slot=slot, seq=seq, code=entry, e=8, nc=1, cap=1,
                          harq_combine=True)
        stim.post(desc, NORMAL)
        stim.expect_status(desc, FRAME_MISSING, note)
        stim.cmd("wait_cpl", stim.jobs)
        harq_status(stim, store)

    # A first transmission whose decode fails
    word = codeword(small, rng)
    for seed in range(0x3810, 0x3850):
        first = Descriptor(tag=0x38000100, slot=slot, seq=1, code=0, e=small.n, nc=2, cap=2)
        frame = noisy_frame(small, word, 2.0, seed)
        if alone(first, small, frame, stim.offset).completion.status == DECODE_FAIL:
            break
    else:
        raise RuntimeError("no seed fails at cap 2")
    harq_job(stim, store, first, frame, note="decode fails")
    stim.cmd("wait_cpl", stim.jobs)
    harq_status(stim, store)

    # Jobs of other codes that never write the process
    stim.wr(REG_FRAME_TIMEOUT, 300)
    run(2, 1, ", nc 3, frame dropped", nc=3)
    missing(3, 2, "GF(32) entry, no frame")
    result = run(4, 0, ", after the failed decode")
    assert not result.completion.harq_reset

    # An older frame of another q is dropped ahead of the combining frame
    late, frame, note = short(8, 0)
    stim.post(late, NORMAL)
    stim.cmd("wait", 100)
    stale = Descriptor(tag=0, slot=slot, seq=5, code=2, e=codes[2].n)
    stim.frame(stale, make_frame(codes[2], [0] * codes[2].n, codes[2].n, 0, 0, 0), 32)
    stim.frame(late, frame, small.q)
    result = harq_job(stim, store, late, frame, note=note + ", behind an older frame",
                      send_frame=False)
    assert not result.completion.harq_reset
    stim.cmd("wait_cpl", stim.jobs)
    harq_status(stim, store)
    stim.cmd("expect_drop", 1)

    # The same jobs on an invalid process, whose records keep harq_reset at 0
    stim.wr(REG_HARQ_CLEAR, 1 << slot)
    store.clear(1 << slot)
    harq_status(stim, store)
    run(9, 1, ", cap 0, frame dropped", cap=0)
    missing(10, 2, "process invalid, no frame")
    stim.wr(REG_FRAME_TIMEOUT, DEFAULT_TIMEOUT)

    # The combining job ends in a halt that a record of slot 5 starts. Its
    # record is discarded, but its frame is in the process.
    maker = JobMaker(stim, rng, 0x38100000)
    trigger, trigger_frame = maker(5, 1)
    held, held_frame, note = short(11, 0, e=40)
    stim.cmd("mem_err", f"{CPL_BASE + 16 * stim.jobs:08X}", 3)
    stim.post(held, NORMAL)
    stim.post(trigger, NORMAL)
    stim.cmd("wait", 200)
    stim.send(trigger, trigger_frame)
    harq_job(stim, store, trigger, trigger_frame, note="record write answered DECERR",
             send_frame=False)
    settle(stim)
    stim.rd(REG_STATUS, 1, 1)
    stim.wr(REG_HARQ_CLEAR, 1 << slot, SLVERR)
    stim.send(held, held_frame)
    harq_job(stim, store, held, held_frame, note=note + ", completes in the halt",
             send_frame=False)
    stim.cmd("expect_discard", f"{held.tag:08X}")
    stim.jobs -= 1
    stim.cmd("wait", 400)
    stim.cmd("check_cpl", stim.jobs)
    harq_status(stim, store)

    # After the clear the next frame combines with the one of the halt
    stim.wr(REG_IRQ_STATUS, IRQ_FATAL)
    stim.rd(REG_STATUS, 0, 1)
    desc, frame, note = short(12, 0)
    result = harq_job(stim, store, desc, frame, note=note + ", after the halt")
    assert not result.completion.harq_reset
    done = [item for item in stim.results if item.completion.tag not in (trigger.tag, held.tag)]
    check_halt_end(stim, done, 3 << 4 | 3 << 1 | 1)
    harq_status(stim, store)


# =============================================================================
# Two jobs of one process queued back to back, encode jobs on slots 8 to 11
# =============================================================================

def test_harq_queued_pairs(stim):
    if only(stim, "default"):
        return
    codes = setup_three_codes(stim)
    wide = codes[2]
    store = HarqStore()
    rng = random.Random(0x3700)
    maker = JobMaker(stim, rng, 0x37000000)

    # Processes 0 to 3 hold noiseless words of entry 0
    for slot in range(4):
        desc, frame = maker(slot, 1)
        harq_job(stim, store, desc, frame, note="fills the process")
    stim.cmd("wait_cpl", stim.jobs)
    harq_status(stim, store)

    def encoder(slot, note, beats=None):
        desc = Descriptor(tag=maker.next_tag(), slot=slot, seq=1, code=2, e=0, encode=True)
        info = [rng.randrange(wide.q) for _ in range(wide.km)]
        result = run_encode_job(desc, wide, True, info, beats, stim.build)
        describe(stim, desc, result, note)
        return desc, info, result, beats

    def encode_sent(job):
        desc, info, result, beats = job
        encode_frame(stim, desc, info, wide.q, beats)
        expect(stim, result)

    # Slot 11 holds an encode job while bit 3 is cleared
    live = encoder(11, "GF(32), slot 11 live while process 3 is cleared")
    stim.post(live[0], NORMAL)
    stim.cmd("wait", 100)
    stim.wr(REG_HARQ_CLEAR, 1 << 3)
    store.clear(1 << 3)
    harq_status(stim, store)

    # The first job of each pair on the normal ring, the second on the
    # background ring, where it waits for the first to complete
    plan = [
        (dict(entry=0, e=10), dict(entry=0, e=10)),
        (dict(entry=0, e=32), dict(entry=0, e=10)),
        (dict(entry=1, e=10, nc=3), dict(entry=0, e=10)),
        (dict(entry=0, e=10), dict(entry=0, e=10)),
    ]
    pairs = []
    for slot, (first, second) in enumerate(plan):
        pair = []
        for number, fields in enumerate([first, second]):
            fields = dict(fields)
            entry, e = fields.pop("entry"), fields.pop("e")
            desc, frame, _ = short_job(stim, store, rng, maker.next_tag(), slot, 2 + number,
                                       entry, e, **fields)
            pair.append((desc, frame))
        pairs.append(pair)
    start = encoder(8, "GF(32) on slot 8, runs while the decode frames come")
    cut = encoder(10, "GF(32) on slot 10, one beat too many", beats=2)
    stim.post(start[0], NORMAL)
    for pair in pairs:
        stim.post(pair[0][0], NORMAL)
    stim.post(cut[0], NORMAL)
    for pair in pairs:
        stim.post(pair[1][0], BACKGROUND)
    stim.cmd("sink", 30)

    def decode_sent(job, frame=None, note=""):
        desc, whole = job
        frame = whole if frame is None else frame
        code = codes[desc.code]
        stim.frame(desc, frame, code.q)
        text = process_note(store, desc.slot, code, desc.harq_combine)
        return harq_job(stim, store, desc, frame, note=text + note, send_frame=False)

    # Frames in stream order, the second of each pair last
    encode_sent(start)
    decode_sent(pairs[0][0])
    result = decode_sent(pairs[1][0], pairs[1][0][1][:16], ", one beat short")
    assert result.completion.status == FRAME_LENGTH
    result = decode_sent(pairs[2][0], note=", nc 3")
    assert result.completion.status == DESC_INVALID
    encode_sent(cut)
    decode_sent(pairs[3][0])
    encode_sent(live)
    for slot, pair in enumerate(pairs):
        result = decode_sent(pair[1], note=", queued behind the first")
        assert result.completion.harq_reset == (slot == 1)
    stim.cmd("wait_cpl", stim.jobs)
    stim.cmd("sink", 100)
    harq_end(stim, store)


# =============================================================================
# Eight processes of mixed codes, ready jobs and a reset
# =============================================================================

# Entry of each slot in the first and in the combining round
EIGHT_FIRST = [0, 1, 2, 3, 4, 5, 1, 3]
EIGHT_COMBINE = [0, 1, 2, 2, 5, 5, 0, 3]


def test_harq_eight_mixed(stim):
    if only(stim, "default"):
        return
    codes = equal_n_codes()
    stim.setup(codes)
    store = HarqStore()
    rng = random.Random(0x3600)
    tag = 0x36000000
    snr = {4: 5.0, 32: 10.0}
    busy_cap = 31

    def job(slot, seq, entry, e, combine, cap, **fields):
        nonlocal tag
        tag += 1
        code = codes[entry]
        desc = Descriptor(tag=tag, slot=slot, seq=seq, code=entry, e=e,
                          k0=rng.randrange(code.n), nc=2, cap=cap, harq_combine=combine,
                          **fields)
        frame = noisy_frame(code, codeword(code, rng), snr[code.q], tag & 0xFFFF, e, desc.k0)
        return desc, frame, process_note(store, slot, code, combine)

    # Partial first transmissions on every process, back to back
    for slot, entry in enumerate(EIGHT_FIRST):
        desc, frame, note = job(slot, 1, entry, 2 * codes[entry].n // 3, False, 1)
        harq_job(stim, store, desc, frame, note=note)
    stim.cmd("wait_cpl", stim.jobs)
    harq_status(stim, store)

    # Descriptors first, then the frames, so that the status is read a fixed
    # time after the last beat. The fill of a frame's unsent positions holds
    # the stream for a time that the specification does not bound.
    def queue(jobs, ready, urgent=()):
        for desc, frame, _ in jobs:
            stim.post(desc, URGENT if desc.slot in urgent else NORMAL)
        for desc, frame, _ in jobs:
            stim.frame(desc, frame, codes[desc.code].q)
        stim.cmd("wait_input", sum(len(frame_beats(codes[desc.code].q, frame))
                                   for desc, frame, _ in jobs))
        stim.cmd("wait", 40)
        harq_status(stim, store, ready=ready)

    # Slot 0 decodes and slot 1 is loaded. Slots 2 to 6 wait in their
    # processes, and the urgent job of slot 7 preempts slot 1 at its frame's
    # end, which sends the GF(32) job back to its process.
    stim.comment(f"cap {busy_cap} decode bound {decode_time(codes[0], busy_cap)}")
    jobs = []
    for slot, entry in enumerate(EIGHT_COMBINE):
        if slot == 0:
            fields = dict(e=codes[entry].n, cap=busy_cap, et_disable=True)
        else:
            fields = dict(e=24 if slot > 1 else 40, cap=2 if slot > 1 else 4)
        jobs.append(job(slot, 2, entry, combine=True, **fields))
    for desc, frame, note in jobs:
        harq_job(stim, store, desc, frame, note=note, send_frame=False)
    queue(jobs, 0x7E, urgent=(7,))
    stim.cmd("wait_cpl", stim.jobs)
    harq_status(stim, store)

    # A reset while slots 2 and 3 wait in their processes, with no records
    stim.comment("jobs cut by the reset, no records")
    jobs = []
    for slot in range(4):
        entry = EIGHT_COMBINE[slot]
        cap = busy_cap if slot == 0 else 2
        jobs.append(job(slot, 3, entry, codes[entry].n if slot == 0 else 24, True, cap,
                        et_disable=slot == 0))
    queue(jobs, 0x0C)
    kept = {entry: codes[entry] for entry in (0, 2)}
    resetup(stim, kept, 4)
    store.reset()

    # Combining frames of both q after the reset start afresh
    for slot, entry in [(0, 0), (2, 2), (3, 2)]:
        desc, frame, note = short_job(stim, store, rng, tag + 1 + slot, slot, 4, entry, 6)
        assert harq_job(stim, store, desc, frame, note=note).completion.harq_reset
    harq_end(stim, store)


# =============================================================================
# Encoder shapes
# =============================================================================

# q, Z, nb, mb: every block-row count for each field, at small and large N
ENCODE_SHAPES = [
    (4, 8, 2, 1), (4, 160, 24, 2), (4, 40, 12, 3), (4, 96, 5, 4), (4, 16, 32, 5),
    (4, 120, 32, 6), (32, 32, 32, 1), (32, 8, 3, 2), (32, 24, 10, 3), (32, 32, 29, 4),
    (32, 16, 20, 5), (32, 8, 7, 6), (32, 32, 32, 6),
]


def encode_shapes(stim, shapes, seed):
    rng = random.Random(seed)
    codes = {entry: random_staircase(q, z, nb, mb, seed + entry)
             for entry, (q, z, nb, mb) in enumerate(shapes)}
    stim.setup(codes)
    store = HarqStore()
    stim.cmd("sink", 40)
    stim.cmd("gaps", 80)
    seq = [0] * 16

    def next_seq(slot):
        seq[slot] = (seq[slot] + 1) % 16
        return seq[slot]

    # Four shortenings of every code, a decode frame between encodes
    tag = seed << 16
    for entry, code in codes.items():
        for number, s in enumerate([0, 1, rng.randrange(2, code.km - 1), code.km - 1]):
            slot = 8 + (4 * entry + number) % 8
            desc = Descriptor(tag=tag, slot=slot, seq=next_seq(slot), code=entry, e=0, s=s,
                              encode=True)
            encode_job(stim, desc, [rng.randrange(code.q) for _ in range(code.km - s)],
                       note=f"q {code.q} mb {code.mb} S {s}")
            tag += 1
            if number % 2 == 1:
                slot = (entry + number) % 8
                ds = rng.randrange(code.km // 2)
                dp = rng.randrange((code.km - ds) // 4 + 1)
                length = buffer_length(code, ds, dp)
                decode = Descriptor(tag=tag, slot=slot, seq=next_seq(slot), code=entry,
                                    e=rng.randrange(length // 2, length + 9),
                                    k0=rng.randrange(length), s=ds, p=dp,
                                    nc=rng.choice([1, 2]), cap=rng.choice([1, 3, 6]))
                snr = 6.0 if code.q == 4 else 12.0
                harq_job(stim, store, decode,
                         noisy_frame(code, codeword(code, rng, ds), snr, tag, decode.e,
                                     decode.k0, ds, dp),
                         note=f"decode between encodes, Es/N0 {snr} dB")
                tag += 1
        stim.cmd("wait_cpl", stim.jobs)
    stim.cmd("sink", 100)
    stim.check_counters()


def test_enc_shapes_gf4(stim):
    if only(stim, "default"):
        return
    encode_shapes(stim, [shape for shape in ENCODE_SHAPES if shape[0] == 4], 0x3F40)


def test_enc_shapes_gf32(stim):
    if only(stim, "default"):
        return
    encode_shapes(stim, [shape for shape in ENCODE_SHAPES if shape[0] == 32], 0x3F20)


# =============================================================================
# Encode and decode output order
# =============================================================================

def test_enc_dec_order(stim):
    if only(stim, "default"):
        return
    team = load_code("gf4_n3888")
    team32 = load_code("gf32_n928")
    tiny = load_code("gf4_z8_mb1")
    wide = random_staircase(32, 32, 32, 6, 0x3F01)
    stim.setup({0: team, 1: team32, 2: tiny, 3: wide})
    store = HarqStore()
    rng = random.Random(0x3F00)
    stim.cmd("order")
    tag = 0x3F000001

    # A long decode, then an encode frame right behind it: the encode is
    # ready long before the decode ends, so its packet goes first
    pairs = [(0, team, 0, 8, 100), (1, team32, GF32_SHORTENED, 9, 100),
             (0, team, 500, 10, 30), (1, team32, 300, 11, 30)]
    for number, (entry, code, s, encode_slot, sink) in enumerate(pairs):
        stim.cmd("sink", sink)
        decode = Descriptor(tag=tag, slot=number, seq=1, code=entry,
                            e=buffer_length(code, s, 0), s=s, nc=2, cap=10, et_disable=True)
        frame = noisy_frame(code, codeword(code, rng, s), 6.0 if code.q == 4 else 12.0, tag,
                            s=s)
        result = run_harq_job(decode, code, True, frame, stim.offset, store, stim.build)
        describe(stim, decode, result, "cap 10, early termination off")
        ring_post(stim, decode, frame, code.q)
        info = [rng.randrange(code.q) for _ in range(code.km - s)]
        encode = Descriptor(tag=tag + 1, slot=encode_slot, seq=1, code=entry, e=0, s=s,
                            encode=True)
        encoded = run_encode_job(encode, code, True, info, build=stim.build)
        describe(stim, encode, encoded, f"behind the decode, output ready {sink} %")
        stim.post(encode, NORMAL)
        encode_frame(stim, encode, info, code.q)
        expect(stim, encoded)
        expect(stim, result)
        stim.cmd("wait_cpl", stim.jobs)
        tag += 2

    # A short decode, then the encode of the largest GF(32) shape behind it
    for number, sink in enumerate([100, 25]):
        stim.cmd("sink", sink)
        decode = Descriptor(tag=tag, slot=4 + number, seq=1, code=2, e=tiny.n, nc=1, cap=1)
        harq_job(stim, store, decode, make_frame(tiny, codeword(tiny, rng), tiny.n, 0, 0, 0),
                 note="short decode ahead of a long encode")
        encode = Descriptor(tag=tag + 1, slot=12 + number, seq=1, code=3, e=0, s=number * 100,
                            encode=True)
        encode_job(stim, encode, [rng.randrange(32) for _ in range(wide.km - encode.s)],
                   note="Z 32 nb 32 mb 6")
        stim.cmd("wait_cpl", stim.jobs)
        tag += 2
    stim.cmd("sink", 100)
    stim.check_counters()


# =============================================================================
# GF(32) next to GF(4)
# =============================================================================

def test_gf32_mix(stim):
    if only(stim, "default"):
        return
    team32 = load_code("gf32_n928")
    small32 = random_staircase(32, 8, 6, 2, 0x3B01)
    small = load_code("gf4_z16_mb2")
    team = load_code("gf4_n3888")
    stim.setup({0: team32, 1: small32, 2: small, 3: team})
    store = HarqStore()
    rng = random.Random(0x3B00)
    stim.cmd("sink", 70)
    stim.cmd("gaps", 85)

    # Frames back to back, GF(32) and GF(4) in turn, at both caps and nc
    plan = [
        (0, 1, 1, GF32_SHORTENED, 0, 11.0), (2, 1, 31, 0, 0, 6.0),
        (0, 2, 31, GF32_SHORTENED, 30, 12.0), (3, 2, 1, 0, 0, 7.0),
        (1, 1, 31, 10, 6, 11.0), (0, 2, 1, 200, 100, 12.5),
        (2, 2, 31, 8, 4, 7.0), (1, 2, 1, 0, 15, 10.0),
        (0, 1, 31, GF32_SHORTENED, 0, 10.5), (3, 1, 31, 100, 200, 8.0),
        (1, 1, 1, 20, 0, 12.0), (0, 2, 31, 600, 150, 12.0),
    ]
    seq = [0] * 8
    for number, (entry, nc, cap, s, p, snr) in enumerate(plan):
        code = stim.codes[entry][0]
        slot = number % 8
        seq[slot] += 1
        length = buffer_length(code, s, p)
        e = rng.choice([length, length - length // 5, length + length // 3])
        desc = Descriptor(tag=0x3B000001 + number, slot=slot, seq=seq[slot], code=entry, e=e,
                          k0=rng.randrange(length), s=s, p=p, nc=nc, cap=cap,
                          et_disable=number % 4 == 3, harq_combine=number >= 8)
        harq_job(stim, store, desc,
                 noisy_frame(code, codeword(code, rng, s), snr, 0x3B00 + number, e, desc.k0, s,
                             p),
                 note=f"Es/N0 {snr} dB")
    stim.cmd("wait_cpl", stim.jobs)
    stim.cmd("sink", 100)
    harq_status(stim, store)
    stim.check_counters()


SOAK3_TESTS = {
    "harq_code_change": test_harq_code_change,
    "harq_same_n": test_harq_same_n,
    "harq_untouched": test_harq_untouched,
    "harq_all_ready": test_harq_all_ready,
    "harq_q_same_n": test_harq_q_same_n,
    "harq_error_ends": test_harq_error_ends,
    "harq_queued_pairs": test_harq_queued_pairs,
    "harq_eight_mixed": test_harq_eight_mixed,
    "enc_shapes_gf4": test_enc_shapes_gf4,
    "enc_shapes_gf32": test_enc_shapes_gf32,
    "enc_dec_order": test_enc_dec_order,
    "gf32_mix": test_gf32_mix,
}
