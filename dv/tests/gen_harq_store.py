# =============================================================================
# gen_harq_store.py : HARQ store cases with repeats, stalls and saturation
# =============================================================================

import os
import random
import sys
from collections import Counter

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model.block import OK, Descriptor, frame_beats  # noqa: E402
from model.checknode import COST_MAX, normalize  # noqa: E402
from model.decoder import decode  # noqa: E402
from model.harq import HarqStore  # noqa: E402
from model.ratematch import buffer_length, frame_positions, symbol  # noqa: E402
from gen_harq import (NORMAL, REG_HARQ_CLEAR, REG_HARQ_STATUS,  # noqa: E402
                      SLVERR, codeword, decode_time, harq_job, harq_status, load_code,
                      long_job, noisy_frame, only, pattern_vector)

# Symbols of a frame tried as lost contributions, per job
PROBES = 4

# A repeat at most this many beats after the last contribution to its
# position counts as back to back
NEAR_BEATS = 2

VECTORS_PER_BEAT = {4: 16, 32: 2}

# Large costs for saturation, entry a the cost of the sent symbol xor a
LARGE = [
    (0, 200, 250, 255),
    (0, 255, 255, 130),
    (230, 0, 255, 200),
    (255, 180, 0, 255),
    (100, 255, 220, 0),
]


# =============================================================================
# Reach of a case
# =============================================================================

class Reach:
    """Counts, from the model, of the conditions a case is written to reach."""

    def __init__(self, stim):
        self.stim = stim
        self.counts = Counter()

    def add(self, name, count=1):
        self.counts[name] += count

    def require(self, *names):
        text = ", ".join(f"{name} {self.counts[name]}" for name in sorted(self.counts))
        self.stim.comment(f"reached: {text}")
        for name in names:
            if not self.counts[name]:
                raise RuntimeError(f"{self.stim.name}: the case reaches no {name}")


def accumulate(code, frame, k0, s, p, start, wrap=False):
    """Process vectors after a frame, as the model's combine forms them, and
    the number of additions that saturated. With wrap, sums wrap at 256
    instead, as a faulty adder would."""
    q = code.q
    certain = [0] + [COST_MAX] * (q - 1)
    acc = [[0] * q if start is None else list(start[n]) for n in range(code.n)]
    saturated = 0
    for n, vec in zip(frame_positions(code, len(frame), k0, s, p), frame):
        raw = [a + b for a, b in zip(acc[n], normalize(list(vec)))]
        low = min(raw)
        if max(raw) - low > COST_MAX:
            saturated += 1
        if wrap:
            raw = [r % (COST_MAX + 1) for r in raw]
        acc[n] = normalize(raw)
    for n in range(code.km - s, code.km):
        acc[n] = list(certain)
    return acc, saturated


def outcome(stim, code, desc, vectors):
    result = decode(code, [symbol(list(v)) for v in vectors], desc.nc, desc.cap,
                    desc.et_disable, stim.offset)
    return result.ok, result.iters, result.decisions[:code.km - desc.s]


def repeats(code, desc):
    """Positions carried twice or more by the frame, and the repeats that
    come at most NEAR_BEATS beats after the last contribution."""
    per_beat = VECTORS_PER_BEAT[code.q]
    order = frame_positions(code, desc.e, desc.k0, desc.s, desc.p)
    last = {}
    near = 0
    indices = []
    for f, n in enumerate(order):
        if n in last:
            indices.append(f)
            if f // per_beat - last[n] // per_beat <= NEAR_BEATS:
                near += 1
        last[n] = f
    positions = sum(1 for count in Counter(order).values() if count > 1)
    return positions, near, indices, shared_rows(code, order)


def shared_rows(code, order):
    """Beats that write a GF(4) row of eight positions of one block column
    that the beat before also wrote, as an unaligned start or a skip leaves."""
    if code.q != 4:
        return 0
    per_beat = VECTORS_PER_BEAT[4]
    rows = [{(n // code.z, n % code.z // 8) for n in order[b:b + per_beat]}
            for b in range(0, len(order), per_beat)]
    return sum(1 for b in range(1, len(rows)) if rows[b] & rows[b - 1])


def stale(code, desc, frame):
    """The frame with the last contribution before every near repeat lost."""
    per_beat = VECTORS_PER_BEAT[code.q]
    last = {}
    lost = list(frame)
    for f, n in enumerate(frame_positions(code, desc.e, desc.k0, desc.s, desc.p)):
        if n in last and f // per_beat - last[n] // per_beat <= NEAR_BEATS:
            lost[last[n]] = [0] * code.q
        last[n] = f
    return lost


def store_job(stim, reach, store, desc, frame, ring=NORMAL, note="", send_frame=True):
    """A decode job against the process store, with its reach counted and a
    few lost contributions tried on the model. A lost contribution that
    changes the record or the packet shows that the case would catch it."""
    code = stim.codes[desc.code][0]
    start, _ = store.start(desc.slot, code, desc.harq_combine)
    positions, near, indices, shared = repeats(code, desc)
    vectors, saturated = accumulate(code, frame, desc.k0, desc.s, desc.p, start)
    result = harq_job(stim, store, desc, frame, ring, note, send_frame)
    assert vectors == store.processes[desc.slot].vectors
    seen = (result.completion.status == OK, result.completion.iters, result.decisions)
    assert outcome(stim, code, desc, vectors) == seen

    # Lost contributions of repeated symbols
    rng = random.Random(desc.tag)
    visible = 0
    tried = rng.sample(indices, min(PROBES, len(indices)))
    for f in tried:
        lost = list(frame)
        lost[f] = [0] * code.q
        faulty, _ = accumulate(code, lost, desc.k0, desc.s, desc.p, start)
        visible += outcome(stim, code, desc, faulty) != seen

    # Every repeat near its last contribution reads the sum without it
    hazard_visible = 0
    if near:
        faulty, _ = accumulate(code, stale(code, desc, frame), desc.k0, desc.s, desc.p, start)
        hazard_visible = int(outcome(stim, code, desc, faulty) != seen)

    # Sums that wrap instead of saturating
    wrap_visible = 0
    if saturated:
        faulty, _ = accumulate(code, frame, desc.k0, desc.s, desc.p, start, wrap=True)
        wrap_visible = int(outcome(stim, code, desc, faulty) != seen)

    stim.comment(f"positions repeated {positions}, repeats within {NEAR_BEATS} beats {near}, "
                 f"rows shared with the beat before {shared}, saturated sums {saturated}, lost repeats visible {visible} of {len(tried)}, "
                 f"stale near repeats visible {hazard_visible}, wrap visible {wrap_visible}")
    reach.add("repeated positions", positions)
    reach.add("near repeats", near)
    reach.add("shared rows", shared)
    reach.add("saturated sums", saturated)
    reach.add("visible lost repeats", visible)
    reach.add("visible stale repeats", hazard_visible)
    reach.add("visible wraps", wrap_visible)
    if start is not None:
        reach.add("combined frames")
        if positions:
            reach.add("combined frames with repeats")
    if result.completion.harq_reset:
        reach.add("harq_reset records")
    return result


def shape_frame(code, word, shape, snr, seed):
    e, k0, s, p = shape
    return noisy_frame(code, word, snr, seed, e=e, k0=k0, s=s, p=p)


def chain_jobs(stim, code, entry, slot, tag, shapes, caps, snr, seed):
    """Descriptors and noisy frames of one packet sent as a chain of frames
    (E, k0, S, P), the first starting afresh and the rest combining."""
    rng = random.Random(seed)
    word = codeword(code, rng, max(shape[2] for shape in shapes))
    jobs = []
    for number, (shape, cap) in enumerate(zip(shapes, caps)):
        e, k0, s, p = shape
        assert e <= 16384 and k0 < buffer_length(code, s, p)
        desc = Descriptor(tag=tag + number, slot=slot, seq=(number + 1) & 0xF, code=entry, e=e,
                          k0=k0, s=s, p=p, nc=1 + number % 2, cap=cap,
                          harq_combine=number > 0)
        jobs.append((desc, shape_frame(code, word, shape, snr, seed * 16 + number)))
    return jobs


def run_chain(stim, reach, store, jobs, note, ring=NORMAL):
    for number, (desc, frame) in enumerate(jobs):
        store_job(stim, reach, store, desc, frame, ring,
                  f"{note}, frame {number + 1} of {len(jobs)}")


def interleave(chains):
    """Jobs of several chains in turn, one of each at a time."""
    order = []
    for number in range(max(len(chain) for chain in chains)):
        order.extend(chain[number] for chain in chains if number < len(chain))
    return order


# =============================================================================
# Repeats within a frame
# =============================================================================

def test_harq_store_repeats_gf4(stim):
    if only(stim, "default"):
        return
    [team] = stim.setup_codes("gf4_n3888")
    store = HarqStore()
    reach = Reach(stim)
    stim.cmd("gaps", 75)
    stim.cmd("sink", 60)
    shapes = [(16384, 0, 0, 0), (9000, 1234, 300, 100), (16383, 2000, 1000, 500),
              (5000, 77, 0, 2000)]
    jobs = chain_jobs(stim, team, 0, 1, 0x3A000001, shapes, [1, 2, 1, 10], -9.0, 0x3A0)
    run_chain(stim, reach, store, jobs, "team GF(4) code, repeats")
    stim.cmd("wait_cpl", stim.jobs)
    harq_status(stim, store)
    stim.check_counters()
    reach.require("repeated positions", "combined frames with repeats", "visible lost repeats",
                  "shared rows")


def test_harq_store_repeats_gf32(stim):
    if only(stim, "default"):
        return
    [code] = stim.setup_codes("gf32_n928")
    store = HarqStore()
    reach = Reach(stim)
    stim.cmd("gaps", 80)
    stim.cmd("sink", 50)
    shapes = [(16384, 0, 91, 0), (2500, 400, 150, 37), (9001, 800, 91, 10)]
    jobs = chain_jobs(stim, code, 0, 3, 0x3B000001, shapes, [1, 2, 2], -4.0, 0x3B0)
    run_chain(stim, reach, store, jobs, "team GF(32) code, repeats")
    stim.cmd("wait_cpl", stim.jobs)
    harq_status(stim, store)
    stim.check_counters()
    reach.require("repeated positions", "combined frames with repeats", "visible lost repeats")


def test_harq_store_repeats_small(stim):
    if only(stim, "default"):
        return
    tiny, small = stim.setup_codes("gf4_z8_mb1", "gf4_z16_mb2")
    store = HarqStore()
    reach = Reach(stim)
    stim.cmd("gaps", 85)
    stim.cmd("sink", 70)

    # Buffers of 8 to 32 positions bring a position back within the beat or
    # one or two beats later. The first chain ends near the largest E.
    tiny_shapes = [(40, 0, 0, 20), (100, 3, 0, 0), (57, 5, 4, 12), (30, 1, 0, 16),
                   (16384, 7, 0, 16)]
    small_shapes = [(200, 0, 0, 64), (33, 11, 10, 54), (400, 31, 0, 0), (150, 2, 0, 56),
                    (16000, 2, 20, 44)]
    chains = [chain_jobs(stim, tiny, 0, 0, 0x3C000001, tiny_shapes, [1, 2, 1, 2, 3], -9.0,
                         0x3C0),
              chain_jobs(stim, small, 1, 4, 0x3C000011, small_shapes, [2, 1, 2, 1, 6], -9.0,
                         0x3C1)]
    for desc, frame in interleave(chains):
        store_job(stim, reach, store, desc, frame, note="small code, buffer of "
                  f"{buffer_length(stim.codes[desc.code][0], desc.s, desc.p)} positions")
    stim.cmd("wait_cpl", stim.jobs)
    harq_status(stim, store)
    stim.check_counters()
    reach.require("near repeats", "shared rows", "combined frames with repeats",
                  "visible lost repeats", "visible stale repeats")


# =============================================================================
# Processes interleaved under stalls
# =============================================================================

def test_harq_store_interleave(stim):
    if only(stim, "default"):
        return
    team, gf32, small = stim.setup_codes("gf4_n3888", "gf32_n928", "gf4_z16_mb2")
    store = HarqStore()
    reach = Reach(stim)
    stim.cmd("gaps", 55)
    stim.cmd("sink", 35)

    # Context 0 decodes to cap 12 and context 1 holds a cap-31 job, so the
    # first frame of every chain goes to its process only and is loaded
    # later. The chains are posted together, so that loads and later frames
    # meet on the store.
    for tag, slot, cap in [(0x3D000041, 1, 12), (0x3D000042, 3, 31)]:
        desc, frame = long_job(team, 0, tag, slot, tag & 0xFFF, cap=cap)
        store_job(stim, reach, store, desc, frame, note=f"cap {cap}, early termination off")
    chains = [
        chain_jobs(stim, team, 0, 0, 0x3D000001,
                   [(6000, 0, 0, 0), (4100, 3000, 200, 0), (7777, 10, 0, 300)],
                   [2, 1, 2], -9.0, 0x3D0),
        chain_jobs(stim, small, 2, 2, 0x3D000011,
                   [(300, 5, 0, 0), (250, 40, 30, 10), (500, 0, 0, 0)],
                   [1, 2, 1], -9.0, 0x3D1),
        chain_jobs(stim, gf32, 1, 5, 0x3D000021,
                   [(1500, 0, 91, 0), (1200, 700, 91, 40), (2000, 100, 200, 0)],
                   [1, 1, 2], -4.0, 0x3D2),
        chain_jobs(stim, team, 0, 7, 0x3D000031,
                   [(3888, 0, 0, 0), (5000, 1000, 0, 0), (2000, 200, 500, 500)],
                   [1, 2, 1], -9.0, 0x3D3),
    ]
    for desc, frame in interleave(chains):
        store_job(stim, reach, store, desc, frame, note="interleaved")
    for number, chain in enumerate(chains):
        stim.cmd("expect_load", f"{chain[0][0].tag:08X}", 1, int(number < 2))
    stim.cmd("wait_cpl", stim.jobs)
    harq_status(stim, store)
    stim.check_counters()
    reach.require("combined frames with repeats", "shared rows", "visible lost repeats")


# =============================================================================
# Saturation
# =============================================================================

def large_frame(code, word, desc, rng):
    return [pattern_vector(code.q, word[n], LARGE[rng.randrange(len(LARGE))])
            for n in frame_positions(code, desc.e, desc.k0, desc.s, desc.p)]


def test_harq_store_saturate(stim):
    if only(stim, "default"):
        return
    team, small = stim.setup_codes("gf4_n3888", "gf4_z16_mb2")
    store = HarqStore()
    reach = Reach(stim)
    rng = random.Random(0x3E0)
    stim.cmd("gaps", 80)
    stim.cmd("sink", 60)
    plans = [
        (small, 1, 3, [(150, 0, 0, 0), (90, 50, 20, 6), (300, 7, 0, 0)]),
        (team, 0, 6, [(8000, 0, 0, 0), (4000, 3000, 100, 0), (12000, 5, 0, 888)]),
    ]
    tag = 0x3E000001
    for code, entry, slot, shapes in plans:
        word = codeword(code, rng, max(shape[2] for shape in shapes))
        for number, (e, k0, s, p) in enumerate(shapes):
            desc = Descriptor(tag=tag, slot=slot, seq=number + 1, code=entry, e=e, k0=k0, s=s,
                              p=p, nc=2, cap=1 + number, harq_combine=number > 0)
            store_job(stim, reach, store, desc, large_frame(code, word, desc, rng),
                      note="large costs with repeats")
            tag += 1
    stim.cmd("wait_cpl", stim.jobs)
    harq_status(stim, store)
    stim.check_counters()
    reach.require("saturated sums", "visible wraps", "combined frames with repeats")


# =============================================================================
# Reset and HARQ_CLEAR around a HARQ frame
# =============================================================================

def test_harq_store_reset_clear(stim):
    if only(stim, "default"):
        return
    tiny, team = stim.setup_codes("gf4_z8_mb1", "gf4_n3888")
    codes = {0: tiny, 1: team}
    store = HarqStore()
    reach = Reach(stim)
    rng = random.Random(0x3F0)
    word = codeword(tiny, rng, 20)
    tag = 0x3F000001

    def tiny_job(seq, e, k0, s, p, combine, snr=-9.0):
        desc = Descriptor(tag=tag + seq, slot=2, seq=seq, code=0, e=e, k0=k0, s=s, p=p, nc=1,
                          cap=2, harq_combine=combine)
        return desc, noisy_frame(tiny, word, snr, tag + seq, e=e, k0=k0, s=s, p=p)

    # A first frame, then a combining frame cut by a reset mid-stream
    store_job(stim, reach, store, *tiny_job(1, 60, 0, 20, 4, False), note="first frame")
    stim.cmd("wait_cpl", stim.jobs)
    cut, cut_frame = tiny_job(2, 16384, 3, 20, 4, True)
    stim.comment(f"job {cut.tag:08X} combines 16,384 symbols into 8 positions and is cut by "
                 "a reset, no record")
    stim.post(cut, NORMAL)
    stim.frame(cut, cut_frame, tiny.q)
    stim.cmd("wait_input", 300)
    stim.reset(3)
    store.reset()

    # A HARQ_CLEAR write, a HARQ_STATUS read and a frame of one beat at the
    # first edge after the reset. The frame waits for its descriptor.
    after, after_frame = tiny_job(3, 16, 5, 20, 4, True)
    [beat] = frame_beats(tiny.q, after_frame)
    stim.cmd("first_edge", f"{REG_HARQ_CLEAR:04X}", "FF", f"{REG_HARQ_STATUS:04X}", 0, "FFFF",
             f"{after.tuser:02X}")
    stim.cmd(1, f"{beat:0128X}")
    stim.tail = [0, 0, 0]
    stim.setup(codes, reset=0)
    stim.post(after, NORMAL)
    result = store_job(stim, reach, store, after, after_frame, send_frame=False,
                       note="one beat at the first edge after the reset, harq_reset")
    assert result.completion.harq_reset
    stim.cmd("wait_cpl", stim.jobs)
    store_job(stim, reach, store, *tiny_job(4, 1000, 1, 20, 4, True),
              note="combines with the frame after the reset")
    stim.cmd("wait_cpl", stim.jobs)

    # A team code process streams repeats while process 2 is cleared. The
    # status read follows the clear directly, and a clear that names the
    # busy slot is refused and leaves process 2 alone.
    team_word = codeword(team, rng)
    team_jobs = []
    for number, (e, k0) in enumerate([(5000, 0), (16384, 1800), (4000, 3000)]):
        desc = Descriptor(tag=tag + 0x10 + number, slot=5, seq=number + 1, code=1, e=e, k0=k0,
                          nc=2, cap=1 + number, harq_combine=number > 0)
        team_jobs.append((desc, noisy_frame(team, team_word, -9.0, tag + 0x10 + number, e=e,
                                            k0=k0)))
    store_job(stim, reach, store, *team_jobs[0], note="team code, first frame")
    stim.cmd("wait_cpl", stim.jobs)
    store_job(stim, reach, store, *team_jobs[1], note="process 2 cleared while it streams")
    stim.cmd("wait_input", 200)
    stim.wr(REG_HARQ_CLEAR, 1 << 2)
    store.clear(1 << 2)
    stim.rd(REG_HARQ_STATUS, 0, 1 << 2)
    stim.wr(REG_HARQ_CLEAR, 1 << 5 | 1 << 3, SLVERR)
    stim.rd(REG_HARQ_STATUS, 0, 1 << 2)
    stim.cmd("wait_cpl", stim.jobs)
    harq_status(stim, store)

    result = store_job(stim, reach, store, *tiny_job(5, 200, 6, 20, 4, True),
                       note="after HARQ_CLEAR, harq_reset")
    assert result.completion.harq_reset
    stim.cmd("wait_cpl", stim.jobs)
    result = store_job(stim, reach, store, *team_jobs[2], note="the refused clear left it")
    assert not result.completion.harq_reset
    store_job(stim, reach, store, *tiny_job(6, 48, 2, 20, 4, True), note="combines again")
    stim.cmd("wait_cpl", stim.jobs)
    harq_status(stim, store)
    stim.check_counters()
    reach.require("harq_reset records", "near repeats", "visible lost repeats")


# =============================================================================
# Process loads beside a decode while frames stream in
# =============================================================================

def test_harq_store_load(stim):
    if only(stim, "default"):
        return
    team, gf32 = stim.setup_codes("gf4_n3888", "gf32_n928")
    store = HarqStore()
    reach = Reach(stim)
    stim.cmd("gaps", 80)
    gf4_chain = chain_jobs(stim, team, 0, 2, 0x39000011,
                           [(9000, 100, 0, 0), (6000, 2000, 0, 300), (4500, 0, 200, 0)],
                           [2, 3, 2], -9.0, 0x391)
    gf32_chain = chain_jobs(stim, gf32, 1, 3, 0x39000021,
                            [(2000, 0, 91, 0), (3000, 500, 91, 0), (1700, 9, 120, 30)],
                            [1, 2, 1], -4.0, 0x392)

    # First frames of both processes while the contexts are free
    for jobs in (gf4_chain, gf32_chain):
        store_job(stim, reach, store, *jobs[0], note="first frame")
        stim.cmd("wait_cpl", stim.jobs)

    # Context 0 decodes to cap 12 and context 1 holds a cap-31 job. The
    # combining GF(4) frame ends before context 0 comes free and is loaded
    # into it while context 1 decodes. The combining GF(32) frame streams
    # into its process meanwhile and is loaded later beside the GF(4) decode.
    busy, busy_frame = long_job(team, 0, 0x39000001, 0, 0x393, cap=12)
    waiting, waiting_frame = long_job(team, 0, 0x39000002, 1, 0x394, cap=31)
    store_job(stim, reach, store, busy, busy_frame, note="cap 12, early termination off")
    store_job(stim, reach, store, waiting, waiting_frame, note="cap 31, decodes second")
    ahead = sum(len(frame_beats(4, frame)) for frame in (busy_frame, waiting_frame,
                                                         gf4_chain[1][1]))
    stim.comment(f"{ahead} beats up to the end of the combining GF(4) frame, cap-12 decode "
                 f"bound {decode_time(team, 12)} cycles")
    for desc, frame in (gf4_chain[1], gf32_chain[1]):
        store_job(stim, reach, store, desc, frame, note="combines, waits in its process")
        stim.cmd("expect_load", f"{desc.tag:08X}", 1, 1)
    stim.cmd("wait_cpl", stim.jobs)
    harq_status(stim, store)

    # The process contents after the loads
    for jobs in (gf4_chain, gf32_chain):
        store_job(stim, reach, store, *jobs[2], note="combines after the load")
    stim.cmd("wait_cpl", stim.jobs)
    harq_status(stim, store)
    stim.check_counters()
    reach.require("combined frames with repeats", "visible lost repeats")


HARQ_STORE_TESTS = {
    "harq_store_repeats_gf4": test_harq_store_repeats_gf4,
    "harq_store_repeats_gf32": test_harq_store_repeats_gf32,
    "harq_store_repeats_small": test_harq_store_repeats_small,
    "harq_store_interleave": test_harq_store_interleave,
    "harq_store_saturate": test_harq_store_saturate,
    "harq_store_reset_clear": test_harq_store_reset_clear,
    "harq_store_load": test_harq_store_load,
}
