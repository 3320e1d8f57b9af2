# =============================================================================
# gen_harq.py : top-level HARQ, priority and encode test cases
# =============================================================================

import os
import random
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, ".."))

from fer import batch  # noqa: E402
from model.block import (DECODE_FAIL, OK, PREEMPTED, Completion, Descriptor,  # noqa: E402
                         JobResult, frame_beats, run_job)
from model.channel import make_frame  # noqa: E402
from model.code import Code  # noqa: E402
from model.construct import staircase_pattern  # noqa: E402
from model.encode import info_beats, run_encode_job  # noqa: E402
from model.decoder import ET_EVENTS  # noqa: E402
from model.harq import HarqStore, combine, run_harq_job  # noqa: E402
from model.ratematch import buffer_length, frame_positions  # noqa: E402

CODE_DIR = os.path.join(HERE, "cases", "codes")

# =============================================================================
# Register map
# =============================================================================

REG_ID            = 0x0000
REG_CTRL          = 0x0004
REG_STATUS        = 0x0008
REG_OFFSET        = 0x000C
REG_FRAME_TIMEOUT = 0x0010
REG_IRQ_STATUS    = 0x0014
REG_IRQ_ENABLE    = 0x0018
REG_ERR_INFO      = 0x001C
REG_FATAL_INFO    = 0x0020
REG_HARQ_STATUS   = 0x0024
REG_HARQ_CLEAR    = 0x0028
REG_CNT_FRAMES    = 0x0080
REG_CNT_ITERS     = 0x0084
REG_CNT_FAILS     = 0x0088
REG_CNT_LAT_MAX   = 0x008C
REG_CNT_DROPS     = 0x0090
REG_CNT_ERRORS    = 0x0094
REG_CNT_STOP      = [0x0098, 0x009C, 0x00A0]
REG_ET_SET        = [0x00B0, 0x00B4, 0x00B8]

# Reset value of FRAME_TIMEOUT
DEFAULT_TIMEOUT = 65536


def ring_reg(ring, word):
    return 0x40 + 16 * ring + 4 * word


def code_hdr(entry):
    return 0x4000 + 0x400 * entry


def code_cmd(entry):
    return 0x4004 + 0x400 * entry


def code_blk(entry, row, col):
    return 0x4100 + 0x400 * entry + 4 * (32 * row + col)


# Rings and ring registers
URGENT, NORMAL, BACKGROUND, CPL_RING = range(4)
RING_BASE, RING_SIZE, RING_HEAD, RING_TAIL = range(4)

# Interrupt bits
IRQ_CPL             = 0x01
IRQ_ERR             = 0x02
IRQ_FAIL            = 0x04
IRQ_DROP            = 0x08
IRQ_FATAL           = 0x10
IRQ_CODE            = 0x20
IRQ_ALL             = 0x3F
IRQ_COMPLETION_BITS = 0x07

# Bus responses
EXOKAY = 1
SLVERR = 2
DECERR = 3



def fatal_info(resp):
    """FATAL_INFO of a failed record write: completion ring, record bit set."""
    return resp << 4 | CPL_RING << 1 | 1


def read_fatal_info(ring, resp):
    """FATAL_INFO of a failed descriptor read: its ring, record bit clear."""
    return resp << 4 | ring << 1


# Memory map of the testbench memory
DESC_BASE      = [0x0001_0000, 0x0002_0000, 0x0003_0000]
CPL_BASE       = 0x0008_0000
DESC_RING_SIZE = 64
CPL_RING_SIZE  = 64

# =============================================================================
# Codes and decode time
# =============================================================================

# Pipeline depth D and issue beats per check group, by q
DEPTH = {4: 13, 32: 22}
GROUP_BEATS = {4: 1, 32: 4}
GF32_SHORTENED = 91
URGENT_MARGIN = 200
LATENCY_LIMIT = 1200
# Cycles allowed for a descriptor fetch, the readout and the record write
# around a timed window. The windows catch an order or a wait that is wrong
# by hundreds of cycles, not a few cycles of drift.
ALLOWANCE = 150


def load_code(name):
    return Code.load(os.path.join(CODE_DIR, name + ".txt"))


def harq_setup(stim, seed, *names):
    """Program the named codes as entries 0 onwards, and return them with an
    empty process store and a generator seeded for the test."""
    return stim.setup_codes(*names), HarqStore(), random.Random(seed)


def decode_time(code, cap):
    """The specification's bound on one decode, check-only pass included."""
    depth = DEPTH[code.q]
    beats = GROUP_BEATS[code.q]
    groups = code.z // 8
    return (cap * code.mb * (beats * groups + depth - beats) + beats * code.mb * groups +
            3 * depth - (beats - 1))


def codeword(code, rng, s=0):
    info = [rng.randrange(code.q) for _ in range(code.km - s)] + [0] * s
    return code.encode(info)


def only(stim, build):
    """Mark a test for one build. True when this build skips it, so the
    model need not run."""
    stim.cmd("only", build)
    return (build == "default") != stim.build.has_harq


def pattern_vector(q, symbol, pattern):
    return [pattern[symbol ^ a] for a in range(q)]


# =============================================================================
# Stimulus helpers
# =============================================================================

def expect_fields(result, harq_field):
    """Fields of an expect line. The rule and u_last go last, only where
    either is not 0, and harq_reset comes before them."""
    cpl = result.completion
    fields = ["expect", f"{cpl.tag:08X}", f"{cpl.status:X}", f"{cpl.iters:X}", int(cpl.unsat),
              f"{cpl.slot:X}", f"{cpl.seq:X}", f"{len(result.beats):X}"]
    if harq_field or cpl.rule or cpl.u_last:
        fields.append(int(cpl.harq_reset))
    if cpl.rule or cpl.u_last:
        fields += [cpl.rule, f"{cpl.u_last:X}"]
    return fields


def et_cover(stim, result):
    """Rule outcomes of the model that the record does not show, for the
    testbench's cover points."""
    events = result.decode.events if result.decode is not None else set()
    mask = sum(1 << bit for bit, name in enumerate(ET_EVENTS) if name in events)
    if mask:
        stim.cmd("et_cover", f"{result.completion.tag:08X}", f"{mask:X}")


def expect(stim, result):
    stim.cmd(*expect_fields(result, True))
    for beat in result.beats:
        stim.cmd(f"{beat:064X}")
    et_cover(stim, result)
    stim.note_expect(result)
    stim.jobs += 1
    stim.results.append(result)


def describe(stim, desc, result, note):
    cpl = result.completion
    kind = "encode" if desc.encode else (f"E {desc.e} k0 {desc.k0} S {desc.s} P {desc.p} nc "
                                         f"{desc.nc} cap {desc.cap} combine "
                                         f"{int(desc.harq_combine)}")
    rules = f" et_set {desc.et_set}, rule {cpl.rule} u_last {cpl.u_last}" if desc.et_set else ""
    stim.comment(f"job {desc.tag:08X} slot {desc.slot} code {desc.code} {kind}{rules}: status "
                 f"{cpl.status} iters {cpl.iters} harq_reset {int(cpl.harq_reset)} {note}")


def send(stim, desc, frame, q, ring=NORMAL):
    stim.post(desc, ring)
    stim.frame(desc, frame, q)


def harq_job(stim, store, desc, frame, ring=NORMAL, note="", send_frame=True):
    """Decode job of the default build against the process store."""
    code, valid = stim.codes[desc.code]
    result = run_harq_job(desc, code, valid, frame, stim.offset, store, stim.build,
                          et_sets=stim.et_sets)
    describe(stim, desc, result, note)
    if send_frame:
        send(stim, desc, frame, code.q, ring)
    expect(stim, result)
    return result


def plain_job(stim, desc, frame, ring=NORMAL, note="", status=None):
    """Decode job without HARQ. `status` forces an outcome that the model
    cannot see from one job alone, such as a preemption."""
    code, valid = stim.codes[desc.code]
    if status is None:
        result = run_job(desc, code, valid, frame, stim.offset, stim.build,
                         et_sets=stim.et_sets)
    else:
        result = JobResult(Completion(desc.tag, status, desc.slot, desc.seq), [])
    describe(stim, desc, result, note)
    send(stim, desc, frame, code.q, ring)
    expect(stim, result)
    return result


def encode_frame(stim, desc, info, q, beats=None):
    values = info_beats(q, info)
    if beats is not None:
        values = (values + [0] * beats)[:beats]
    stim.cmd("frame", f"{desc.tuser:02X}", f"{len(values):X}")
    for i, beat in enumerate(values):
        stim.cmd(int(i == len(values) - 1), f"{beat:0128X}")


def encode_job(stim, desc, info, ring=NORMAL, note="", beats=None):
    code, valid = stim.codes.get(desc.code, (None, False))
    q = code.q if code else 4
    count = beats if beats is not None else len(info_beats(q, info))
    result = run_encode_job(desc, code, valid, info, count, stim.build)
    describe(stim, desc, result, note)
    stim.post(desc, ring)
    encode_frame(stim, desc, info, q, beats)
    expect(stim, result)
    return result


def harq_status(stim, store, ready=0):
    stim.rd(REG_HARQ_STATUS, store.status_word() | ready << 8, 0xFFFF)


def harq_end(stim, store):
    stim.cmd("wait_cpl", stim.jobs)
    harq_status(stim, store)
    stim.check_counters()


def urgent_bound(stim, tag, limit, own, label="urgent"):
    window = limit + own + ALLOWANCE
    stim.comment(f"{label} output within {window} cycles of its last input beat: bound "
                 f"{limit}, own decode {own}, allowance {ALLOWANCE}")
    stim.cmd("latency_bound", f"{tag:08X}", window)


def resetup(stim, codes, cycles):
    """Reset of a few cycles, a HARQ_STATUS read in the first cycle after it,
    then the usual setup."""
    stim.tail = [0, 0, 0]
    start = len(stim.lines)
    stim.setup(codes)
    stim.lines[start] = f"reset {cycles}"
    stim.lines.insert(start + 1, f"rd {REG_HARQ_STATUS:04X} 00000000 FFFFFFFF 0")


def noisy_frame(code, word, snr, seed, e=None, k0=0, s=0, p=0):
    nrng = np.random.default_rng(seed)
    if e is None:
        e = buffer_length(code, s, p)
    return make_frame(code, word, e, k0, s, p, snr, nrng)


def alone(desc, code, frame, offset):
    """Outcome of a frame decoded without any earlier transmission."""
    return run_harq_job(desc, code, True, frame, offset, HarqStore(), check=False)


def quick(code, desc, vectors, offset):
    """Success and iterations of a decode from mother-code vectors, by the
    batch decoder. It only screens seeds for a wanted outcome, and the model
    then gives the expected values."""
    app = np.array([vectors], dtype=np.int32)
    result = batch.decode(batch.Layout(code), app, app.argmin(axis=2), desc.nc, desc.cap,
                          batch.fixed_format(offset), desc.et_disable)
    return bool(result.ok[0]), int(result.iters[0])


# =============================================================================
# Combining
# =============================================================================

def split_packet(stim, code, entry, slot, plan, snr, seed, s=0, tag=0x4A000000, seq=1):
    """Descriptors and frames of one packet sent as [(k0, E)]. None when a
    transmission alone or a combination short of the whole decodes, or when
    the whole does not."""
    rng = random.Random(seed)
    word = codeword(code, rng, s)
    parts = []
    vectors = None
    for number, (k0, e) in enumerate(plan):
        frame = noisy_frame(code, word, snr, seed * 16 + number, e, k0, s)
        desc = Descriptor(tag=tag + number, slot=slot, seq=(seq + number) & 0xF, code=entry,
                          e=e, k0=k0, s=s, nc=2, cap=10, harq_combine=number > 0)
        vectors = combine(code, frame, k0, s, 0, vectors)
        final = number == len(plan) - 1
        if quick(code, desc, vectors, stim.offset)[0] != final:
            return None
        if quick(code, desc, combine(code, frame, k0, s, 0), stim.offset)[0]:
            return None
        parts.append((desc, frame))
    return parts


def first_split(stim, code, entry, slot, plan, snr, seeds, s=0, tag=0x4A000000, seq=1):
    for seed in seeds:
        parts = split_packet(stim, code, entry, slot, plan, snr, seed, s, tag, seq)
        if parts is not None:
            return parts
    raise RuntimeError(f"no seed gives failing parts and a good whole at {snr} dB")


def combine_until(stim, store, code, entry, slot, plan, snr, seeds, s=0, tag=0x4A000000):
    parts = first_split(stim, code, entry, slot, plan, snr, seeds, s, tag)
    for number, (desc, frame) in enumerate(parts):
        note = (f"transmission {number + 1} of {len(plan)}, k0 {desc.k0} E {desc.e}, "
                f"Es/N0 {snr} dB")
        result = harq_job(stim, store, desc, frame, note=note)
        assert result.completion.status == (OK if number == len(plan) - 1 else DECODE_FAIL)
        stim.cmd("wait_cpl", stim.jobs)


def test_harq_two(stim):
    if only(stim, "default"):
        return
    [code] = stim.setup_codes("gf4_n3888")
    store = HarqStore()
    length = code.n
    plan = [(0, 2411), (length // 2, 2600)]
    combine_until(stim, store, code, 0, 2, plan, 7.0, [3, 4, 5, 6], tag=0x4A000001)
    harq_status(stim, store)
    stim.check_counters()


def test_harq_three(stim):
    if only(stim, "default"):
        return
    [code] = stim.setup_codes("gf4_n3888")
    store = HarqStore()
    third = code.n // 3
    plan = [(0, 1750), (third, 1600), (2 * third, 1900)]
    combine_until(stim, store, code, 0, 3, plan, 7.0, [7, 8, 9, 10], tag=0x4B000001)
    harq_status(stim, store)


def test_harq_gf32(stim):
    if only(stim, "default"):
        return
    [code] = stim.setup_codes("gf32_n928")
    store = HarqStore()
    length = buffer_length(code, GF32_SHORTENED, 0)
    plan = [(0, 520), (length // 2, 560)]
    combine_until(stim, store, code, 0, 4, plan, 11.5, [11, 12, 13, 14], s=GF32_SHORTENED,
                  tag=0x4C000001)
    harq_status(stim, store)


def test_harq_three_gf32(stim):
    if only(stim, "default"):
        return
    [code] = stim.setup_codes("gf32_n928")
    store = HarqStore()
    length = buffer_length(code, GF32_SHORTENED, 0)
    plan = [(0, 330), (length // 3, 300), (2 * length // 3, 360)]
    combine_until(stim, store, code, 0, 5, plan, 11.5, range(21, 29), s=GF32_SHORTENED,
                  tag=0x4D000001)
    harq_status(stim, store)
    stim.check_counters()


# =============================================================================
# Saturation
# =============================================================================

# Costs relative to the sent symbol: entry a is the cost of symbol xor a
PATTERNS = [
    (0, 90, 200, 250),
    (150, 160, 230, 240),
    (0, 200, 255, 255),
    (20, 255, 0, 255),
    (255, 128, 255, 0),
    (40, 0, 120, 255),
]


def pattern_frame(code, word, e, k0, s, rng, weights):
    positions = frame_positions(code, e, k0, s, 0)
    return [pattern_vector(code.q, word[n], PATTERNS[rng.choices(range(len(PATTERNS)),
                                                                 weights)[0]])
            for n in positions]


def test_harq_saturate(stim):
    if only(stim, "default"):
        return
    (small, team), store, rng = harq_setup(stim, 61, "gf4_z16_mb2", "gf4_n3888")

    # First transmission sets (0, 90, 200, 250), the second adds (150, 160, 230, 240)
    word = codeword(small, rng)
    first = [pattern_vector(4, x, PATTERNS[0]) for x in word]
    second = [pattern_vector(4, x, PATTERNS[1]) for x in word]
    for number, frame in enumerate([first, second]):
        desc = Descriptor(tag=0x5A000001 + number, slot=0, seq=number + 1, code=0, e=small.n,
                          nc=2, cap=8, harq_combine=number > 0)
        harq_job(stim, store, desc, frame, note="every position (0, 90, 200, 250) "
                 + ("then (150, 160, 230, 240)" if number else ""))
        stim.cmd("wait_cpl", stim.jobs)
    assert store.processes[0].vectors[0] == pattern_vector(4, word[0], (0, 100, 255, 255))

    # Repeats inside frames on top of saturated process vectors
    for code, entry, slot, s in [(small, 0, 1, 6), (team, 1, 2, 300)]:
        word = codeword(code, rng, s)
        length = buffer_length(code, s, 0)
        for number, (e, k0) in enumerate([(2 * length + 5, 0), (length + length // 2, length // 3),
                                          (length, 2 * length // 3)]):
            frame = pattern_frame(code, word, e, k0, s, rng, [4, 4, 2, 1, 1, 2])
            desc = Descriptor(tag=0x5B000001 + 16 * slot + number, slot=slot, seq=number + 1,
                              code=entry, e=e, k0=k0, s=s, nc=2, cap=8,
                              harq_combine=number > 0)
            harq_job(stim, store, desc, frame, note="large costs with repeats")
            stim.cmd("wait_cpl", stim.jobs)
    harq_status(stim, store)


# =============================================================================
# Length errors, HARQ_CLEAR and code changes
# =============================================================================

def test_harq_length(stim):
    if only(stim, "default"):
        return
    (code, other), store, rng = harq_setup(stim, 71, "gf4_z16_mb2", "gf4_z8_mb1")
    slot = 5
    first_word = codeword(code, rng)
    word = codeword(code, rng)

    def desc(seq, combining, entry=0):
        return Descriptor(tag=0x1E000000 + seq, slot=slot, seq=seq, code=entry,
                          e=stim.codes[entry][0].n, nc=2, cap=8, harq_combine=combining)

    def run(job, frame, note):
        harq_job(stim, store, job, frame, note=note)
        stim.cmd("wait_cpl", stim.jobs)
        harq_status(stim, store)

    # A good frame, then a combining frame one beat short
    run(desc(1, False), make_frame(code, first_word, code.n, 0, 0, 0), "noiseless first word")
    short = make_frame(code, first_word, code.n, 0, 0, 0)[:code.n - 16]
    run(desc(2, True), short, "one beat short, process made invalid")

    # The next combining frame starts afresh, and a combine with the first word would differ
    for seed in range(80, 120):
        frame = noisy_frame(code, word, 4.0, seed)
        fresh = alone(desc(0, True), code, frame, stim.offset)
        mixed = HarqStore()
        run_harq_job(desc(0, False), code, True, make_frame(code, first_word, code.n, 0, 0, 0),
                     stim.offset, mixed, check=False)
        combined = run_harq_job(desc(0, True), code, True, frame, stim.offset, mixed,
                                check=False)
        if fresh.completion.status == OK and fresh.beats != combined.beats:
            break
    else:
        raise RuntimeError("no frame tells a fresh start from a combine")
    run(desc(3, True), frame, "after the length error, harq_reset")
    run(desc(4, True), noisy_frame(code, word, 4.0, 200), "combines with the last frame")

    # HARQ_CLEAR of an idle process, then of a process whose slot holds a job
    stim.wr(REG_HARQ_CLEAR, 1 << slot)
    store.clear(1 << slot)
    harq_status(stim, store)
    run(desc(5, True), noisy_frame(code, word, 6.0, 201), "after HARQ_CLEAR, harq_reset")
    held = desc(6, True)
    frame = noisy_frame(code, word, 4.0, 202)
    stim.post(held, NORMAL)
    stim.cmd("wait", 100)
    stim.wr(REG_HARQ_CLEAR, 1 << slot, SLVERR)
    stim.frame(held, frame, code.q)
    harq_job(stim, store, held, frame, note="HARQ_CLEAR refused while the slot held it",
             send_frame=False)
    stim.cmd("wait_cpl", stim.jobs)

    # A combining frame of another code starts afresh
    run(desc(7, True, entry=1), make_frame(other, [0] * other.n, other.n, 0, 0, 0),
        "other code, harq_reset")
    stim.check_counters()


# =============================================================================
# Preemption, reset and urgent jobs
# =============================================================================

def long_job(code, entry, tag, slot, seed, cap=12, snr=8.0):
    rng = random.Random(seed)
    word = codeword(code, rng)
    desc = Descriptor(tag=tag, slot=slot, seq=tag & 0xF, code=entry, e=code.n, nc=1, cap=cap,
                      et_disable=True)
    return desc, noisy_frame(code, word, snr, seed)


def test_harq_preempt(stim):
    if only(stim, "default"):
        return
    (code, small), store, rng = harq_setup(stim, 91, "gf4_n3888", "gf4_z16_mb2")

    # A partial first transmission of the packet that is preempted later
    word = codeword(code, rng)
    first = Descriptor(tag=0x9A000001, slot=1, seq=1, code=0, e=1500, nc=2, cap=10)
    harq_job(stim, store, first, noisy_frame(code, word, 7.0, 92, e=1500), note="partial")
    stim.cmd("wait_cpl", stim.jobs)

    # Context 0 decodes to cap 12, context 1 holds the combining background job
    busy, frame = long_job(code, 0, 0x9A000002, 0, 93)
    harq_job(stim, store, busy, frame, note="cap 12, early termination off")
    second = Descriptor(tag=0x9A000003, slot=1, seq=2, code=0, e=2600, k0=1500, nc=2, cap=10,
                        harq_combine=True)
    result = harq_job(stim, store, second, noisy_frame(code, word, 7.0, 94, e=2600, k0=1500),
                      ring=BACKGROUND, note="preempted, then reloaded from its process")
    assert result.completion.status == OK
    stim.cmd("wait", 600)

    # The urgent frame takes context 1 while the decode of context 0 runs
    urgent = Descriptor(tag=0x9A000004, slot=2, seq=3, code=1, e=small.n, nc=1, cap=4)
    harq_job(stim, store, urgent, make_frame(small, codeword(small, rng), small.n, 0, 0, 0),
             ring=URGENT, note="urgent")
    stim.cmd("wait_cpl", stim.jobs)
    harq_status(stim, store)


def noiseless_first(stim, slot, tag, seed):
    """Team GF(4) code on its own, and a noiseless first job on the process."""
    code = load_code("gf4_n3888")
    codes = {0: code}
    stim.setup(codes)
    store = HarqStore()
    rng = random.Random(seed)
    old_word = codeword(code, rng)
    word = codeword(code, rng)
    first = Descriptor(tag=tag, slot=slot, seq=1, code=0, e=code.n, nc=2, cap=10)
    harq_job(stim, store, first, make_frame(code, old_word, code.n, 0, 0, 0), note="noiseless")
    stim.cmd("wait_cpl", stim.jobs)
    return code, codes, store, first, old_word, word


def cut_frame(stim, code, slot, tag, word, seed):
    """Combining frame that a reset will cut, so it leaves no record."""
    stim.comment("combining frame cut by a reset, no record")
    cut = Descriptor(tag=tag, slot=slot, seq=2, code=0, e=code.n, nc=2, cap=10,
                     harq_combine=True)
    stim.post(cut, NORMAL)
    stim.frame(cut, noisy_frame(code, word, 7.0, seed), code.q)


def test_harq_reset_mid(stim):
    if only(stim, "default"):
        return
    slot = 6
    code, codes, store, desc, old_word, word = noiseless_first(stim, slot, 0x6E000001, 101)
    harq_status(stim, store)

    # Reset while the combining frame streams in, which abandons the job
    cut_frame(stim, code, slot, 0x6E000002, word, 102)
    stim.cmd("wait", 120)
    resetup(stim, codes, 4)
    store.reset()

    # Every process is invalid after the reset, so the next combine starts afresh
    frame = noisy_frame(code, word, 7.5, 103)
    after = Descriptor(tag=0x6E000003, slot=slot, seq=3, code=0, e=code.n, nc=2, cap=10,
                       harq_combine=True)
    mixed = HarqStore()
    run_harq_job(desc, code, True, make_frame(code, old_word, code.n, 0, 0, 0), stim.offset,
                 mixed, check=False)
    combined = run_harq_job(after, code, True, frame, stim.offset, mixed, check=False)
    result = harq_job(stim, store, after, frame, note="after the reset, harq_reset")
    assert result.completion.harq_reset and result.beats != combined.beats
    stim.cmd("wait_cpl", stim.jobs)
    harq_status(stim, store)


def test_urgent_drain(stim):
    code, small = stim.setup_codes("gf4_n3888", "gf4_z16_mb2")
    rng = random.Random(111)
    stim.cmd("sink", 5)

    # Context 0 decodes fast and drains slowly while context 1 decodes to cap 12
    quick = Descriptor(tag=0xD7000001, slot=0, seq=1, code=0, e=code.n, nc=1, cap=10)
    plain_job(stim, quick, make_frame(code, codeword(code, rng), code.n, 0, 0, 0),
              note="noiseless, drains at 5 % ready")
    busy, frame = long_job(code, 0, 0xD7000002, 1, 112)
    plain_job(stim, busy, frame, note="cap 12")
    stim.cmd("wait", 480)
    urgent = Descriptor(tag=0xD7000003, slot=2, seq=3, code=1, e=small.n, nc=2, cap=6)
    plain_job(stim, urgent, noisy_frame(small, codeword(small, rng), 7.0, 113), ring=URGENT,
              note="urgent, starts while context 0 drains")
    stim.cmd("wait_cpl", stim.jobs)
    stim.cmd("sink", 100)


def test_urgent_head_min(stim):
    if only(stim, "min"):
        return
    code, small = stim.setup_codes("gf4_n3888", "gf4_z16_mb2")
    rng = random.Random(121)

    # Context 0 decodes, context 1 holds a loaded job, a third frame waits at the head
    busy, frame = long_job(code, 0, 0x4E000001, 0, 122)
    plain_job(stim, busy, frame, note="cap 12")
    loaded, frame = long_job(code, 0, 0x4E000002, 1, 123)
    plain_job(stim, loaded, frame, status=PREEMPTED, note="loaded, preempted by the urgent frame")
    waiting = Descriptor(tag=0x4E000003, slot=2, seq=3, code=0, e=code.n, nc=1, cap=10)
    plain_job(stim, waiting, make_frame(code, codeword(code, rng), code.n, 0, 0, 0),
              status=PREEMPTED, note="waits at the stream head, dropped for the urgent job")
    stim.cmd("wait", 600)
    urgent = Descriptor(tag=0x4E000004, slot=3, seq=4, code=1, e=small.n, nc=2, cap=6)
    plain_job(stim, urgent, noisy_frame(small, codeword(small, rng), 7.0, 124), ring=URGENT,
              note="urgent, behind the waiting frame")
    stim.cmd("wait_cpl", stim.jobs)
    stim.check_counters()


def test_urgent_wait(stim):
    code, small = stim.setup_codes("gf4_n3888", "gf4_z16_mb2")
    rng = random.Random(131)
    has_harq = stim.build.has_harq
    store = HarqStore()
    limit = decode_time(code, 31) + URGENT_MARGIN
    own = decode_time(small, 1)
    stim.comment(f"decode time at cap 31 {decode_time(code, 31)}, urgent bound {limit}, "
                 f"urgent job's own decode {own}")

    def job(desc, frame, ring=NORMAL, note="", status=None):
        if has_harq:
            return harq_job(stim, store, desc, frame, ring, note)
        return plain_job(stim, desc, frame, ring, note, status)

    # The urgent job alone gives its own decode and readout time
    urgent_frame = make_frame(small, codeword(small, rng), small.n, 0, 0, 0)
    alone_desc = Descriptor(tag=0x0A000001, slot=3, seq=1, code=1, e=small.n, nc=1, cap=1)
    job(alone_desc, urgent_frame, URGENT, "urgent job alone")
    stim.cmd("wait_cpl", stim.jobs)
    stim.cmd("measure", f"{alone_desc.tag:08X}", "urgent_alone")

    # Both contexts busy on cap-31 decodes, then the urgent job
    busy, frame = long_job(code, 0, 0x0A000002, 0, 132, cap=31)
    job(busy, frame, note="cap 31, in progress when the urgent job arrives")
    stim.cmd("measure", f"{busy.tag:08X}", "cap31_decode")
    loaded, frame = long_job(code, 0, 0x0A000003, 1, 133, cap=31)
    job(loaded, frame, note="loaded, preempted by the urgent job",
        status=None if has_harq else PREEMPTED)
    stim.cmd("wait", 600)

    # By the deadline the loaded job has a record only when it was preempted
    # without HARQ, and the urgent job must have its own.
    written = stim.jobs + 1 - (1 if has_harq else 0)
    urgent = Descriptor(tag=0x0A000004, slot=3, seq=2, code=1, e=small.n, nc=1, cap=1)
    job(urgent, urgent_frame, URGENT, "urgent while both contexts are busy")
    stim.cmd("measure", f"{urgent.tag:08X}", "urgent_busy")

    # The urgent record must be written within the bound, the reloaded job's after it
    window = len(frame_beats(small.q, urgent_frame)) + limit + own + ALLOWANCE
    stim.comment(f"urgent record within {window} cycles of its frame: bound {limit}, own "
                 f"decode {own}, allowance {ALLOWANCE}")
    stim.cmd("wait", window)
    stim.cmd("check_cpl", written)
    stim.cmd("wait_cpl", stim.jobs)


def largest_gf32(seed):
    """GF(32) code of the largest decode time, Z = 32 with six block rows.
    Its shifts are random, because only its decode time matters here."""
    rng = random.Random(seed)
    code = Code(32, 32, 32, 6)
    for block in sorted(staircase_pattern(32, 6)):
        code.blocks[block] = (rng.randrange(32), rng.randrange(1, 32))
    return code


def urgent_behind_gf32(stim, code, s, tag, label):
    """Urgent frame while context 0 decodes a GF(32) job to cap 31 and
    context 1 holds a loaded cap-31 GF(4) job."""
    team = load_code("gf4_n3888")
    small = load_code("gf4_z16_mb2")
    stim.setup({0: code, 1: team, 2: small})
    rng = random.Random(tag)
    store = HarqStore()
    in_progress = decode_time(code, 31)
    limit = in_progress + URGENT_MARGIN

    # A GF(4) decode after a GF(32) one may wait up to D32 for its first group
    own = decode_time(small, 1) + DEPTH[32]
    stim.comment(f"GF(32) decode time at cap 31 {in_progress}, urgent bound {limit}, urgent "
                 f"job's own decode {own}")

    busy = Descriptor(tag=tag, slot=0, seq=1, code=0, e=buffer_length(code, s, 0), s=s, nc=1,
                      cap=31, et_disable=True)
    busy_frame = noisy_frame(code, codeword(code, rng, s), 12.0, tag & 0xFFFF, s=s)
    harq_job(stim, store, busy, busy_frame, note="GF(32) cap 31, in progress when the urgent "
             "job arrives")
    stim.cmd("measure", f"{busy.tag:08X}", f"cap31_{label}_decode")
    loaded, frame = long_job(team, 1, tag + 1, 1, tag & 0xFFFF, cap=31)
    harq_job(stim, store, loaded, frame, note="loaded, preempted by the urgent job, reloaded")
    stim.cmd("wait", len(frame_beats(32, busy_frame)) + len(frame_beats(4, frame)) + ALLOWANCE)

    urgent = Descriptor(tag=tag + 2, slot=3, seq=3, code=2, e=small.n, nc=1, cap=1)
    urgent_frame = make_frame(small, codeword(small, rng), small.n, 0, 0, 0)
    harq_job(stim, store, urgent, urgent_frame, URGENT, "urgent while both contexts are busy")
    stim.cmd("measure", f"{urgent.tag:08X}", f"urgent_busy_{label}")

    # By the deadline the GF(32) job and the urgent job have their records,
    # and the reloaded job has not finished its own cap-31 decode
    window = len(frame_beats(small.q, urgent_frame)) + limit + own + ALLOWANCE
    stim.comment(f"urgent record within {window} cycles of its frame: bound {limit}, own "
                 f"decode {own}, allowance {ALLOWANCE}")
    stim.cmd("wait", window)
    stim.cmd("check_cpl", stim.jobs - 1)
    stim.cmd("wait_cpl", stim.jobs)
    harq_status(stim, store)


def test_urgent_wait_gf32(stim):
    if only(stim, "default"):
        return
    urgent_behind_gf32(stim, load_code("gf32_n928"), GF32_SHORTENED, 0x0B000001, "gf32")


def test_urgent_wait_gf32_max(stim):
    if only(stim, "default"):
        return
    urgent_behind_gf32(stim, largest_gf32(3206), 0, 0x0C000001, "gf32_max")


def test_harq_reload_gf32(stim):
    if only(stim, "default"):
        return
    team, code = stim.setup_codes("gf4_n3888", "gf32_n928")
    store = HarqStore()
    slot = 2
    length = buffer_length(code, GF32_SHORTENED, 0)

    # First transmission of the GF(32) packet, decoded while the contexts are free
    plan = [(0, 420), (length // 2, 600)]
    parts = first_split(stim, code, 1, slot, plan, 11.5, range(31, 47), s=GF32_SHORTENED,
                        tag=0x4F000001)
    desc, frame = parts[0]
    harq_job(stim, store, desc, frame, note="first transmission, fails alone")
    stim.cmd("wait_cpl", stim.jobs)

    # Context 0 decodes to cap 31, context 1 holds a normal job of its own
    busy, busy_frame = long_job(team, 0, 0x4F000003, 0, 211, cap=31)
    harq_job(stim, store, busy, busy_frame, note="cap 31, early termination off")
    loaded, loaded_frame = long_job(team, 0, 0x4F000004, 1, 212, cap=10)
    harq_job(stim, store, loaded, loaded_frame, note="loaded, decodes after context 0")

    # The combining GF(32) frame finds no context and waits in its process
    desc, frame = parts[1]
    result = harq_job(stim, store, desc, frame,
                      note="second transmission, no context, loaded from its process later")
    assert result.completion.status == OK

    # The status is read two thirds into the cap-31 decode, long after the
    # GF(32) frame has ended and well before context 0 comes free
    delay = len(frame_beats(4, busy_frame)) + decode_time(team, 31) * 2 // 3
    stim.comment(f"process {slot} ready without a context {delay} cycles after the frames "
                 f"are queued, cap-31 decode bound {decode_time(team, 31)}")
    stim.cmd("wait", delay)
    harq_status(stim, store, ready=1 << slot)
    harq_end(stim, store)


def test_harq_reset_stream(stim):
    if only(stim, "default"):
        return
    slot = 4
    code, codes, store, _, _, word = noiseless_first(stim, slot, 0x6F000001, 221)

    # The next frame is queued behind the one cut by the reset, so the stream
    # offers its first beat in the first cycle after the reset
    cut_frame(stim, code, slot, 0x6F000002, word, 222)
    after = Descriptor(tag=0x6F000003, slot=slot, seq=3, code=0, e=code.n, nc=2, cap=10,
                       harq_combine=True)
    frame = noisy_frame(code, word, 7.5, 223)
    stim.frame(after, frame, code.q)
    stim.cmd("wait", 150)
    resetup(stim, codes, 2)
    store.reset()

    # The waiting frame meets its job after the setup and starts afresh
    stim.post(after, NORMAL)
    result = harq_job(stim, store, after, frame, note="frame before its descriptor, harq_reset",
                      send_frame=False)
    assert result.completion.harq_reset
    stim.cmd("wait_cpl", stim.jobs)
    harq_status(stim, store)
    stim.cmd("expect_drop", 0)


def test_latency_harq(stim):
    if only(stim, "default"):
        return
    [code] = stim.setup_codes("gf4_n3888")
    store = HarqStore()

    # A short first transmission, then a combining frame that runs to the cap
    for seed in range(400, 440):
        rng = random.Random(seed)
        word = codeword(code, rng)
        first = Descriptor(tag=0x1A000011, slot=0, seq=1, code=0, e=400, nc=1, cap=10)
        second = Descriptor(tag=0x1A000012, slot=0, seq=2, code=0, e=code.n, nc=1, cap=10,
                            harq_combine=True)
        frames = [noisy_frame(code, word, 5.0, seed, e=400), noisy_frame(code, word, 5.0,
                                                                        seed + 1000)]
        vectors = combine(code, frames[1], 0, 0, 0, combine(code, frames[0], 0, 0, 0))
        if quick(code, second, vectors, stim.offset)[1] == 10:
            break
    else:
        raise RuntimeError("no seed runs to the cap")
    result = harq_job(stim, store, first, frames[0], note="short first transmission")
    assert result.completion.iters == 10
    stim.cmd("wait_cpl", stim.jobs)
    stim.cmd("measure", f"{first.tag:08X}", "latency_gf4_cap10_e400")
    result = harq_job(stim, store, second, frames[1], note="combines, runs to the cap")
    assert result.completion.iters == 10
    window = len(frame_beats(4, frames[1])) + LATENCY_LIMIT + ALLOWANCE
    stim.comment(f"record within {window} cycles of the frame: latency limit {LATENCY_LIMIT}")
    stim.cmd("wait", window)
    stim.cmd("check_cpl", stim.jobs)
    stim.cmd("measure", f"{second.tag:08X}", "latency_gf4_cap10_harq")


# =============================================================================
# Encode jobs
# =============================================================================

def info_symbols(code, rng, s):
    return [rng.randrange(code.q) for _ in range(code.km - s)]


def roundtrip(stim, name, snr, s, seed):
    if only(stim, "default"):
        return
    code = load_code(name)
    stim.setup({0: code})
    rng = random.Random(seed)
    tag = 0xEC000001
    for number in range(2):
        desc = Descriptor(tag=tag, slot=8 + number, seq=number + 1, code=0, e=0, s=s,
                          encode=True)
        result = encode_job(stim, desc, info_symbols(code, rng, s), note="encode")
        stim.cmd("wait_cpl", stim.jobs)
        decode = Descriptor(tag=tag + 1, slot=number, seq=number + 1, code=0,
                            e=buffer_length(code, s, 0), s=s, nc=2, cap=10)
        plain_job(stim, decode, noisy_frame(code, result.word, snr, seed + number, s=s),
                  note=f"the codeword at Es/N0 {snr} dB")
        tag += 2
    stim.cmd("wait_cpl", stim.jobs)


def test_enc_roundtrip_gf4(stim):
    roundtrip(stim, "gf4_n3888", 7.5, 0, 141)


def test_enc_roundtrip_gf32(stim):
    roundtrip(stim, "gf32_n928", 12.0, 91, 142)


def test_enc_interleave(stim):
    if only(stim, "default"):
        return
    team, small = stim.setup_codes("gf4_n3888", "gf4_z16_mb2")
    rng = random.Random(151)
    tag = 0xE1000001
    plan = ["enc", "dec", "enc", "dec", "dec", "enc", "enc", "dec"]
    for number, kind in enumerate(plan):
        entry = number % 2
        code = team if entry == 0 else small
        s = [0, 10, 200, 0][number % 4]
        if kind == "enc":
            desc = Descriptor(tag=tag + number, slot=8 + number % 8, seq=number, code=entry, e=0,
                              s=s, encode=True)
            encode_job(stim, desc, info_symbols(code, rng, s), note="encode")
        else:
            word = codeword(code, rng, s)
            desc = Descriptor(tag=tag + number, slot=number % 8, seq=number, code=entry,
                              e=buffer_length(code, s, 0), s=s, nc=1, cap=8)
            plain_job(stim, desc, noisy_frame(code, word, 8.0, 152 + number, s=s),
                      note="decode")
    stim.cmd("wait_cpl", stim.jobs)
    stim.check_counters()


def test_enc_backpressure(stim):
    if only(stim, "default"):
        return
    team, small = stim.setup_codes("gf4_n3888", "gf4_z16_mb2")
    rng = random.Random(161)
    stim.cmd("sink", 30)
    for number, (entry, code, s) in enumerate([(0, team, 0), (1, small, 5), (0, team, 1000)]):
        desc = Descriptor(tag=0xEB000001 + number, slot=8 + number, seq=number, code=entry, e=0,
                          s=s, encode=True)
        encode_job(stim, desc, info_symbols(code, rng, s), note="output ready 30 %")
    word = codeword(small, rng)
    desc = Descriptor(tag=0xEB000004, slot=0, seq=4, code=1, e=small.n, nc=1, cap=4)
    plain_job(stim, desc, make_frame(small, word, small.n, 0, 0, 0), note="decode behind")
    stim.cmd("wait_cpl", stim.jobs)
    stim.cmd("sink", 100)


def test_enc_not_encodable(stim):
    small = load_code("gf4_z16_mb2")
    blocks = {(0, 0): (1, 1), (0, 1): (5, 2), (0, 2): (0, 1), (0, 3): (3, 3),
              (1, 0): (7, 3), (1, 2): (2, 2), (1, 3): (0, 1)}
    crossed = Code(4, 16, 4, 2, blocks)
    assert crossed.refusal() is None and not crossed.is_staircase()
    stim.setup({0: small, 1: crossed})
    rng = random.Random(171)
    tag = 0xEF000001
    cases = [
        ("parity not a staircase", dict(code=1)),
        ("encode slot 3", dict(slot=3)),
        ("S = Km", dict(s=small.km)),
        ("entry never written", dict(code=4)),
        ("valid", dict()),
    ]
    for number, (what, fields) in enumerate(cases):
        values = dict(tag=tag + number, slot=8 + number, seq=number, code=0, e=0, encode=True)
        values.update(fields)
        desc = Descriptor(**values)
        code = stim.codes.get(desc.code, (small, False))[0]
        s = min(desc.s, code.km - 1)
        encode_job(stim, desc, info_symbols(code, rng, s), note=what)
        stim.cmd("wait_cpl", stim.jobs)

    # An information frame one beat short
    team = load_code("gf4_n3888")
    stim.program(2, team)
    if stim.build.has_enc:
        desc = Descriptor(tag=tag + 8, slot=14, seq=8, code=2, e=0, encode=True)
        encode_job(stim, desc, info_symbols(team, rng, 0), beats=13, note="frame a beat short")
        stim.cmd("wait_cpl", stim.jobs)

    # The crossed code still decodes
    desc = Descriptor(tag=tag + 9, slot=0, seq=9, code=1, e=crossed.n, nc=2, cap=4)
    plain_job(stim, desc, make_frame(crossed, [0] * crossed.n, crossed.n, 0, 0, 0),
              note="decode on the entry that cannot encode")
    stim.cmd("wait_cpl", stim.jobs)
    stim.check_counters()


def test_enc_reset_mid(stim):
    if only(stim, "default"):
        return
    team = load_code("gf4_n3888")
    codes = {0: team}
    stim.setup(codes)
    rng = random.Random(181)
    stim.comment("encode cut by a reset, no record")
    cut = Descriptor(tag=0xE5000001, slot=8, seq=1, code=0, e=0, encode=True)
    stim.post(cut, NORMAL)
    encode_frame(stim, cut, info_symbols(team, rng, 0), 4)
    stim.cmd("wait", 50)
    resetup(stim, codes, 3)
    for number in range(2):
        desc = Descriptor(tag=0xE5000002 + number, slot=8 + number, seq=2 + number, code=0, e=0,
                          encode=True)
        encode_job(stim, desc, info_symbols(team, rng, 0), note="after the reset")
    stim.cmd("wait_cpl", stim.jobs)
    stim.check_counters()


def test_urgent_encode(stim):
    if only(stim, "default"):
        return
    (team, small), store, rng = harq_setup(stim, 191, "gf4_n3888", "gf4_z16_mb2")
    limit = decode_time(team, 31) + URGENT_MARGIN
    own = decode_time(small, 1)
    stim.comment(f"decode time at cap 31 {decode_time(team, 31)}, urgent bound {limit}, "
                 f"urgent job's own decode {own}")

    # Context 0 decodes to cap 31, context 1 holds a loaded cap-31 job
    busy, frame = long_job(team, 0, 0x0E000001, 0, 192, cap=31)
    harq_job(stim, store, busy, frame, note="cap 31, in progress when the urgent job arrives")
    stim.cmd("measure", f"{busy.tag:08X}", "cap31_decode_encode")
    loaded, frame = long_job(team, 0, 0x0E000002, 1, 193, cap=31)
    harq_job(stim, store, loaded, frame, note="loaded, preempted by the urgent job")

    # Eight encode jobs, on the normal and background rings, all in the job
    # table before the urgent descriptor
    encodes = []
    for number in range(8):
        entry, code, s = [(0, team, 0), (1, small, 3), (0, team, 500), (1, small, 0)][number % 4]
        desc = Descriptor(tag=0x0E000010 + number, slot=8 + number, seq=number, code=entry, e=0,
                          s=s, encode=True)
        info = info_symbols(code, rng, s)
        result = run_encode_job(desc, code, True, info, build=stim.build)
        describe(stim, desc, result, "encode")
        stim.post(desc, NORMAL if number % 2 == 0 else BACKGROUND)
        encodes.append((desc, code, info, result))

    def encode_frames(numbers):
        for number in numbers:
            desc, code, info, result = encodes[number]
            encode_frame(stim, desc, info, code.q)
            expect(stim, result)

    # One encode frame while the loaded job loads, one just ahead of the
    # urgent frame, two just behind it and four near the end of the decode
    encode_frames([0])
    stim.cmd("wait", 600)
    encode_frames([1])
    urgent = Descriptor(tag=0x0E000003, slot=3, seq=3, code=1, e=small.n, nc=1, cap=1)
    urgent_frame = make_frame(small, codeword(small, rng), small.n, 0, 0, 0)
    harq_job(stim, store, urgent, urgent_frame, URGENT, "urgent while both contexts are busy "
             "and encode frames pass")
    encode_frames([2, 3])
    stim.cmd("wait", decode_time(team, 31) - 900)
    encode_frames([4, 5])
    stim.cmd("wait", 300)
    encode_frames([6, 7])

    # The window starts at the urgent frame's last beat, so the encode frame
    # ahead of it, which may hold it at the stream head for one encode, is
    # not counted
    urgent_bound(stim, urgent.tag, limit, own)
    stim.cmd("measure", f"{urgent.tag:08X}", "urgent_busy_encode")
    harq_end(stim, store)


HARQ_TESTS = {
    "harq_two": test_harq_two,
    "harq_three": test_harq_three,
    "harq_gf32": test_harq_gf32,
    "harq_three_gf32": test_harq_three_gf32,
    "harq_saturate": test_harq_saturate,
    "harq_length": test_harq_length,
    "harq_preempt": test_harq_preempt,
    "harq_reset_mid": test_harq_reset_mid,
    "urgent_drain": test_urgent_drain,
    "urgent_head_min": test_urgent_head_min,
    "urgent_wait": test_urgent_wait,
    "urgent_wait_gf32": test_urgent_wait_gf32,
    "urgent_wait_gf32_max": test_urgent_wait_gf32_max,
    "harq_reload_gf32": test_harq_reload_gf32,
    "harq_reset_stream": test_harq_reset_stream,
    "latency_harq": test_latency_harq,
    "enc_roundtrip_gf4": test_enc_roundtrip_gf4,
    "enc_roundtrip_gf32": test_enc_roundtrip_gf32,
    "enc_interleave": test_enc_interleave,
    "enc_backpressure": test_enc_backpressure,
    "enc_not_encodable": test_enc_not_encodable,
    "enc_reset_mid": test_enc_reset_mid,
    "urgent_encode": test_urgent_encode,
}
