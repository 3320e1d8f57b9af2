# =============================================================================
# gen_latency.py : record latency of a held last input beat
# =============================================================================

import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model.block import Descriptor, frame_beats  # noqa: E402
from model.channel import make_frame  # noqa: E402
from model.encode import info_beats, run_encode_job  # noqa: E402
from model.harq import HarqStore, run_harq_job  # noqa: E402
from model.ratematch import buffer_length  # noqa: E402
from gen_harq import (NORMAL, codeword, describe, encode_frame, expect, harq_status,  # noqa: E402
                      info_symbols, load_code, noisy_frame, only)

# Fill positions written per cycle, by q
FILL_RATE = {4: 16, 32: 2}


def fill_cycles(code, desc):
    """Cycles of fill written ahead of a frame's first symbol."""
    return (code.n - desc.e) // FILL_RATE[code.q]


def one_beat(stim, code, entry, tag, slot, seq, rng, **fields):
    """Descriptor and frame of a one-beat decode frame."""
    desc = Descriptor(tag=tag, slot=slot, seq=seq, code=entry, nc=1, cap=1, **fields)
    frame = make_frame(code, codeword(code, rng, desc.s), desc.e, desc.k0, desc.s, desc.p)
    assert len(frame_beats(code.q, frame)) == 1
    return desc, frame


def queue(stim, store, jobs, note=""):
    """Post every job, then queue the frames back to back and expect the
    model's results."""
    results = []
    for desc, frame in jobs:
        code, valid = stim.codes[desc.code]
        result = run_harq_job(desc, code, valid, frame, stim.offset, store, stim.build)
        describe(stim, desc, result, note)
        stim.post(desc, NORMAL)
        results.append(result)
    for desc, frame in jobs:
        stim.frame(desc, frame, stim.codes[desc.code][0].q)
    for result in results:
        expect(stim, result)
    return results


def hold(stim, desc, cycles, why):
    stim.comment(f"job {desc.tag:08X}: last input beat held at least {cycles} cycles, {why}")
    stim.cmd("expect_hold", f"{desc.tag:08X}", cycles)


# =============================================================================
# One-beat frames behind the fill of their own descriptors
# =============================================================================

def fill_case(stim, fill_code, small, tag):
    """Two one-beat frames whose descriptors leave nearly the whole codeword
    to fill, and a one-beat frame of a small code behind them. The beat that
    completes a frame waits at the port while the frame's own fill is
    written. In the default build the third frame finds no context and is
    loaded from its process later."""
    stim.setup({0: fill_code, 1: small})
    store = HarqStore()
    rng = random.Random(tag)
    v = {4: 16, 32: 2}[fill_code.q]
    km = fill_code.km

    first = one_beat(stim, fill_code, 0, tag + 1, 0, 1, rng, e=v, s=km // 3, p=km // 3,
                     k0=rng.randrange(50))
    second = one_beat(stim, fill_code, 0, tag + 2, 1, 2, rng, e=v - 1, p=km - v)
    third = one_beat(stim, small, 1, tag + 3, 2, 3, rng, e=small.n // 2)
    queue(stim, store, [first, second, third], "one beat")
    for desc, _ in [first, second]:
        hold(stim, desc, fill_cycles(fill_code, desc) // 2,
             f"while its own {fill_code.n - desc.e} positions are filled")
    stim.cmd("wait_cpl", stim.jobs)

    # The same behind random gaps and backpressure
    stim.cmd("gaps", 50)
    stim.cmd("sink", 40)
    first = one_beat(stim, fill_code, 0, tag + 4, 0, 4, rng, e=1, s=km - 1)
    second = one_beat(stim, fill_code, 0, tag + 5, 1, 5, rng, e=v, p=km // 2,
                      k0=rng.randrange(100))
    third = one_beat(stim, small, 1, tag + 6, 2, 6, rng, e=small.n // 4, s=4, p=4)
    queue(stim, store, [first, second, third], "one beat, gaps and backpressure")
    hold(stim, second[0], fill_cycles(fill_code, second[0]) // 4,
         "while its own fill is written")
    stim.cmd("wait_cpl", stim.jobs)
    stim.cmd("gaps", 100)
    stim.cmd("sink", 100)
    stim.check_counters()


def test_held_beat_gf4_fill(stim):
    fill_case(stim, load_code("gf4_n3888"), load_code("gf4_z8_mb1"), 0x1B400000)


def test_held_beat_gf32_fill(stim):
    if only(stim, "default"):
        return
    fill_case(stim, load_code("gf32_n928"), load_code("gf4_z8_mb1"), 0x1B320000)


# =============================================================================
# One-beat encode frame behind an encode job whose output is held
# =============================================================================

# Cycles the output stays held after the frames are queued
OUTPUT_HELD = 800


def encode_round(stim, jobs, tail, sink, release):
    """Post the encode jobs and the decode job behind them, queue their
    frames back to back, and hold or slow the output."""
    stim.cmd("sink", sink)
    results = []
    for desc, code, info in jobs:
        result = run_encode_job(desc, code, True, info, build=stim.build)
        describe(stim, desc, result, "encode")
        stim.post(desc, NORMAL)
        results.append(result)
    behind, frame, result = tail
    describe(stim, behind, result, "decode frame behind the waiting encode frame")
    stim.post(behind, NORMAL)
    for desc, code, info in jobs:
        encode_frame(stim, desc, info, code.q)
    stim.frame(behind, frame, 4)
    for result in results + [result]:
        expect(stim, result)
    if release:
        stim.cmd("wait", OUTPUT_HELD)
        stim.cmd("sink", 100)
    stim.cmd("wait_cpl", stim.jobs)
    stim.cmd("sink", 100)


def test_held_beat_encode(stim):
    if only(stim, "default"):
        return
    team, small, tiny, big = stim.setup_codes("gf4_n3888", "gf4_z16_mb2", "gf4_z8_mb1",
                                              "gf32_n928")
    store = HarqStore()
    rng = random.Random(0x1BE)
    tag = 0x1BE00000

    # The team code encode sends 14 beats of information and its codeword
    # waits for the sink, so the one-beat frame behind it waits for the
    # encoder
    rounds = [
        (0, [(team, 0, 0), (small, 1, 0)], True, OUTPUT_HELD // 2),
        (30, [(team, 0, 0), (big, 3, big.km - 100)], False, 20),
        (0, [(big, 3, 0), (team, 0, team.km - 250)], True, OUTPUT_HELD // 2),
    ]
    number = 0
    for sink, plan, release, cycles in rounds:
        jobs = []
        for code, entry, s in plan:
            number += 1
            desc = Descriptor(tag=tag + number, slot=8 + number % 8, seq=number, code=entry, e=0,
                              s=s, encode=True)
            jobs.append((desc, code, info_symbols(code, rng, s)))
        number += 1
        desc = Descriptor(tag=tag + number, slot=number % 8, seq=number, code=2, e=tiny.n, nc=1,
                          cap=2)
        frame = make_frame(tiny, codeword(tiny, rng), tiny.n, 0, 0, 0)
        result = run_harq_job(desc, tiny, True, frame, stim.offset, store, stim.build)
        waiting, code, info = jobs[-1]
        assert len(info_beats(code.q, info)) == 1
        hold(stim, waiting, cycles, "while the encoder holds the job ahead")
        encode_round(stim, jobs, (desc, frame, result), sink, release)
    stim.check_counters()


# =============================================================================
# Combining frames with repeats behind a held stream
# =============================================================================

def test_held_beat_harq_repeats(stim):
    if only(stim, "default"):
        return
    team, tiny = stim.setup_codes("gf4_n3888", "gf4_z8_mb1")
    store = HarqStore()
    rng = random.Random(0x1BC)
    tag = 0x1BC00000
    word = codeword(tiny, rng)

    # Each process starts from a whole frame
    first = []
    for number, slot in enumerate([2, 3, 5]):
        desc = Descriptor(tag=tag + 1 + 4 * number, slot=slot, seq=1, code=1, e=tiny.n, nc=1,
                          cap=2)
        first.append((desc, noisy_frame(tiny, word, 3.0, 0x1BC1 + number)))
    queue(stim, store, first, "first transmission")
    stim.cmd("wait_cpl", stim.jobs)

    # A one-beat frame held at the port through its own fill, and behind it a
    # one-beat combining frame whose buffer of 12 positions repeats within
    # the beat
    ahead = one_beat(stim, team, 0, tag + 2, 0, 2, rng, e=16, p=1000)
    s, p = 8, 12
    repeat = Descriptor(tag=tag + 3, slot=2, seq=2, code=1, e=16, k0=5, s=s, p=p, nc=1, cap=4,
                        harq_combine=True)
    assert buffer_length(tiny, s, p) == 12
    frame = noisy_frame(tiny, word, 1.0, 0x1BC3, e=16, k0=5, s=s, p=p)
    behind = one_beat(stim, tiny, 1, tag + 4, 6, 2, rng, e=16)
    queue(stim, store, [ahead, (repeat, frame), behind], "one beat, repeats")
    hold(stim, ahead[0], fill_cycles(team, ahead[0]) // 2, "while its own fill is written")
    stim.cmd("wait_cpl", stim.jobs)

    # Multi-beat combining frames with repeats behind one-beat fills, with
    # random gaps, so that their beats meet a held stream at random points.
    # The contexts are taken, so the last ones go to their processes.
    stim.cmd("gaps", 60)
    jobs = []
    for number, (slot, other) in enumerate([(0, 2), (1, 3), (4, 5)]):
        ahead = one_beat(stim, team, 0, tag + 16 + 2 * number, slot, 3 + number, rng,
                         e=16 - number, s=500 * number, p=600)
        e = 40 + 37 * number
        k0 = rng.randrange(24)
        combining = Descriptor(tag=tag + 17 + 2 * number, slot=other, seq=3 + number, code=1,
                               e=e, k0=k0, nc=1, cap=4, harq_combine=True)
        jobs += [ahead, (combining, noisy_frame(tiny, word, 0.0, 0x1BC4 + number, e=e, k0=k0))]
    queue(stim, store, jobs, "repeats, input gaps")
    stim.cmd("wait_cpl", stim.jobs)
    stim.cmd("gaps", 100)
    harq_status(stim, store)
    stim.check_counters()


LATENCY_TESTS = {
    "held_beat_gf4_fill": test_held_beat_gf4_fill,
    "held_beat_gf32_fill": test_held_beat_gf32_fill,
    "held_beat_encode": test_held_beat_encode,
    "held_beat_harq_repeats": test_held_beat_harq_repeats,
}
