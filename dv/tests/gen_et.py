# =============================================================================
# gen_et.py : early-termination rule cases
# =============================================================================

import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model.block import (DECODE_FAIL, OK, PREEMPTED, STOP_FROZEN, STOP_STALL,  # noqa: E402
                         STOP_THRESHOLD, Descriptor, frame_beats, run_job)
from model.code import Code  # noqa: E402
from model.construct import build_staircase  # noqa: E402
from model.decoder import (RULE_FROZEN, RULE_NONE, RULE_STALL, RULE_THRESHOLD,  # noqa: E402
                           EtRules)
from model.harq import HarqStore  # noqa: E402
from model.ratematch import buffer_length  # noqa: E402
from gen_directed import code_g20  # noqa: E402
from gen_harq import (ALLOWANCE, GF32_SHORTENED, NORMAL, REG_ET_SET, REG_OFFSET,  # noqa: E402
                      URGENT, URGENT_MARGIN, codeword, decode_time, harq_job, load_code,
                      noisy_frame, plain_job, urgent_bound)

RULE_STATUS = {RULE_STALL: STOP_STALL, RULE_THRESHOLD: STOP_THRESHOLD, RULE_FROZEN: STOP_FROZEN}

# Register bits of an ET_SET word that hold a setting
ET_SET_BITS = 0x03FF1FFF

CAP = 10


def rules(stall=0, frozen=0, at=0, above=0):
    return EtRules(stall=stall, frozen=frozen, threshold_iter=at, threshold_count=above)


# =============================================================================
# Frames found by the model
# =============================================================================

def frame_job(code, entry, tag, slot, snr, seed, **fields):
    """Descriptor and frame of a random codeword, noiseless when snr is None."""
    s = fields.get("s", 0)
    p = fields.get("p", 0)
    fields.setdefault("e", buffer_length(code, s, p))
    fields.setdefault("nc", 1)
    fields.setdefault("cap", CAP)
    fields.setdefault("seq", tag & 0xF)
    word = codeword(code, random.Random(seed), s)
    frame = noisy_frame(code, word, snr, seed, e=fields["e"], k0=fields.get("k0", 0), s=s, p=p)
    return Descriptor(tag=tag, slot=slot, code=entry, **fields), frame


def find(stim, entry, want, seeds, snr, et_sets, tag, slot, **fields):
    """First seed whose job the model decodes as `want` accepts, with the
    given rule sets in ET_SET1 to ET_SET3."""
    code = stim.codes[entry][0]
    for seed in seeds:
        desc, frame = frame_job(code, entry, tag, slot, snr, seed, **fields)
        result = run_job(desc, code, True, frame, stim.offset, stim.build, et_sets=et_sets)
        if want(result):
            return desc, frame
    raise RuntimeError(f"no seed at {snr} dB gives the wanted outcome for job {tag:08X}")


def stops(rule, iters, ok=False):
    """The job stops by `rule` at iteration `iters`. With ok the check-only
    pass succeeds, otherwise the job ends with the rule's status."""
    def want(result):
        cpl = result.completion
        status = OK if ok else RULE_STATUS[rule]
        return cpl.rule == rule and cpl.iters == iters and cpl.status == status
    return want


def ends(status, iters, event=None):
    """The job ends with `status` at iteration `iters` and no rule, with the
    model-only outcome `event` where given."""
    def want(result):
        cpl = result.completion
        seen = event is None or event in result.decode.events
        return cpl.rule == RULE_NONE and cpl.iters == iters and cpl.status == status and seen
    return want


def both(first, second):
    return lambda result: first(result) and second(result)


def has_event(event):
    return lambda result: event in result.decode.events


def run(stim, desc, frame, want, note, **kw):
    """Job against the model, which must meet `want` with the sets written."""
    result = stim.job(desc, frame, note=note, **kw)
    if not want(result):
        raise AssertionError(f"job {desc.tag:08X} does not reach its condition: {note}")
    stim.comment(f"U per iteration {result.decode.unsat}, C "
                 f"{[int(c) for _, c in result.decode.history]}")
    return result


def program(stim, *sets):
    """Write ET_SET1 onwards, each record in before, so that no queued job
    takes the new value."""
    stim.cmd("wait_cpl", stim.jobs)
    for number, value in enumerate(sets, 1):
        stim.comment(f"ET_SET{number}: {value}")
        stim.set_rules(number, value)


def sets_of(*sets):
    return [value.word() for value in sets] + [0] * (3 - len(sets))


def team_setup(stim):
    [code] = stim.setup_codes("gf4_n3888")
    return code


# =============================================================================
# One rule at a time on the GF(4) team code
# =============================================================================

# Two punctured block columns leave checks with two zero vectors. A noiseless
# frame then never changes a decision and U stays constant, and a frame at
# 2 dB changes decisions in every iteration with U nearly constant.
PUNCTURED = dict(p=288)


def test_et_stall(stim):
    team_setup(stim)
    tag = 0xE5000000
    first, second, late = rules(stall=1), rules(stall=2), rules(stall=8)
    program(stim, first, second, late)
    sets = sets_of(first, second, late)
    stim.comment("stall at its earliest iteration W + 1")
    desc, frame = find(stim, 0, stops(RULE_STALL, 2), range(10), None, sets, tag + 1, 0,
                       et_set=1, **PUNCTURED)
    run(stim, desc, frame, stops(RULE_STALL, 2), "W 1, U constant, no decision changes")
    want = both(stops(RULE_STALL, 3), has_event("rule_check_pass_fail"))
    desc, frame = find(stim, 0, want, range(10), 2.0, sets, tag + 2, 1, et_set=2, **PUNCTURED)
    run(stim, desc, frame, want, "W 2, decisions change, the check-only pass fails")
    desc, frame = find(stim, 0, stops(RULE_STALL, CAP - 1), range(10), 2.0, sets, tag + 3, 2,
                       et_set=3, **PUNCTURED)
    run(stim, desc, frame, stops(RULE_STALL, CAP - 1), "W 8, at cap - 1")

    stim.comment("a window that would fire only at the cap, and U = 0 without early "
                 "termination")
    final = rules(stall=CAP - 1)
    program(stim, final)
    sets = sets_of(final, second, late)
    want = ends(DECODE_FAIL, CAP, "cap_over_rule")
    desc, frame = find(stim, 0, want, range(10), 2.0, sets, tag + 4, 3, et_set=1, **PUNCTURED)
    run(stim, desc, frame, want, "W 9, the cap wins")
    want = both(ends(OK, CAP, "rule_u_zero"), lambda r: r.decode.unsat[1] == 0)
    desc, frame = find(stim, 0, want, range(20), 9.0, sets, tag + 5, 4, et_set=2,
                       et_disable=True)
    run(stim, desc, frame, want, "W 2, converges at once, early termination off")
    want = lambda r: r.completion.rule == RULE_STALL  # noqa: E731
    desc, frame = find(stim, 0, want, range(20), 6.0, sets, tag + 6, 5, et_set=2)
    run(stim, desc, frame, want, "W 2 on a full frame at 6 dB")
    stim.check_counters()


def test_et_threshold(stim):
    team_setup(stim)
    tag = 0xE7000000
    first, late, final = rules(at=1), rules(at=CAP - 1, above=100), rules(at=CAP)
    program(stim, first, late, final)
    sets = sets_of(first, late, final)
    stim.comment("threshold at iteration 1, whose writes correct the last errors")
    want = stops(RULE_THRESHOLD, 1, ok=True)
    desc, frame = find(stim, 0, want, range(20), 9.0, sets, tag + 1, 0, et_set=1)
    run(stim, desc, frame, want, "I_T 1, T 0, the check-only pass succeeds")
    want = both(stops(RULE_THRESHOLD, 1), has_event("rule_check_pass_fail"))
    desc, frame = find(stim, 0, want, range(20), 6.0, sets, tag + 2, 1, et_set=1, nc=2)
    run(stim, desc, frame, want, "I_T 1, T 0, the check-only pass fails")
    desc, frame = find(stim, 0, stops(RULE_THRESHOLD, CAP - 1), range(20), 5.0, sets, tag + 3, 2,
                       et_set=2)
    run(stim, desc, frame, stops(RULE_THRESHOLD, CAP - 1), "I_T 9, T 100, at cap - 1")
    want = ends(DECODE_FAIL, CAP, "cap_over_rule")
    desc, frame = find(stim, 0, want, range(20), 5.0, sets, tag + 4, 3, et_set=3)
    run(stim, desc, frame, want, "I_T 10, the cap wins")

    # One frame against T = U_2 and T = U_2 - 1
    desc, frame = find(stim, 0, lambda r: r.completion.iters == CAP, range(20), 6.0, sets,
                       tag + 5, 4)
    code = stim.codes[0][0]
    unsat = run_job(desc, code, True, frame, stim.offset, stim.build).decode.unsat
    at, just = rules(at=2, above=unsat[1]), rules(at=2, above=unsat[1] - 1)
    stim.comment(f"T at U_2 = {unsat[1]} and one below it")
    program(stim, at, just)
    desc.et_set = 1
    run(stim, desc, frame, ends(DECODE_FAIL, CAP), "T = U_2, no stop")
    again = Descriptor(**{**desc.__dict__, "tag": tag + 6, "slot": 5, "seq": 6, "et_set": 2})
    run(stim, again, frame, stops(RULE_THRESHOLD, 2), "T = U_2 - 1")
    stim.check_counters()


def test_et_frozen(stim):
    team_setup(stim)
    tag = 0xEF000000
    first, late, final = rules(frozen=1), rules(frozen=CAP - 1), rules(frozen=CAP)
    program(stim, first, late, final)
    sets = sets_of(first, late, final)
    stim.comment("noiseless frames with two punctured block columns change no decision")
    for number, (et_set, want, note) in enumerate([
            (1, stops(RULE_FROZEN, 1), "F 1, at once"),
            (2, stops(RULE_FROZEN, CAP - 1), "F 9, at cap - 1"),
            (3, ends(DECODE_FAIL, CAP, "cap_over_rule"), "F 10, the cap wins")]):
        desc, frame = find(stim, 0, want, range(10 * number, 10 * number + 10), None, sets,
                           tag + 1 + number, number, et_set=et_set, **PUNCTURED)
        run(stim, desc, frame, want, note)

    stim.comment("the same at 9 dB, nc 2")
    want = lambda r: r.completion.rule == RULE_FROZEN  # noqa: E731
    desc, frame = find(stim, 0, want, range(100, 140), 9.0, sets, tag + 4, 3, et_set=1, nc=2,
                       **PUNCTURED)
    run(stim, desc, frame, want, "F 1 at 9 dB")
    stim.check_counters()


# =============================================================================
# Precedence
# =============================================================================

def test_et_precedence(stim):
    team_setup(stim)
    tag = 0xEA000000
    every, no_stall, frozen_only = (rules(stall=1, frozen=2, at=2), rules(frozen=2, at=2),
                                    rules(frozen=2, at=3))
    program(stim, every, no_stall, frozen_only)
    sets = sets_of(every, no_stall, frozen_only)
    stim.comment("U constant and no decision changes, so every rule holds at iteration 2")
    cases = [(1, stops(RULE_STALL, 2), "stall ahead of threshold and frozen"),
             (2, stops(RULE_THRESHOLD, 2), "threshold ahead of frozen"),
             (3, stops(RULE_FROZEN, 2), "frozen alone")]
    for number, (et_set, want, note) in enumerate(cases):
        if number < 2:
            want = both(want, has_event("rules_at_once"))
        desc, frame = find(stim, 0, want, range(5), None, sets, tag + 1 + number, number,
                           et_set=et_set, **PUNCTURED)
        run(stim, desc, frame, want, note)

    stim.comment("success in an iteration where the frozen rule holds")
    success = rules(frozen=1, stall=1)
    program(stim, success)
    sets = sets_of(success, no_stall, frozen_only)
    want = ends(OK, 2, "success_over_rule")
    desc, frame = find(stim, 0, want, range(20), 9.0, sets, tag + 4, 3, et_set=1)
    run(stim, desc, frame, want, "F 1 and W 1, success at iteration 2")
    stim.check_counters()


# =============================================================================
# Twenty groups per layer
# =============================================================================

def g20_rows():
    """GF(4), Z = 160, two block rows: twenty groups per layer as in et_g20,
    but the decisions keep moving after the first iteration."""
    return build_staircase(4, 160, 4, 2, 0xE21)[0]


def differs_after(stim, entry, desc, frame, iters):
    """The decisions after iteration iters + 1 differ from those after
    iters, so a write of the next iteration that is not squashed shows in
    the packet."""
    code = stim.codes[entry][0]
    runs = [Descriptor(**{**desc.__dict__, "cap": i, "et_set": 0, "et_disable": True})
            for i in (iters, iters + 1)]
    words = [run_job(d, code, True, frame, stim.offset, stim.build).decisions for d in runs]
    return words[0] != words[1]


# Cycles for the end of the intake and a readout of at most five beats, small
# enough that a decode which runs on to its cap of 31 fails the bound
G20_READOUT = 40


def g20_bound(stim, desc, result):
    code = stim.codes[desc.code][0]
    iters = result.completion.iters
    limit = decode_time(code, iters) + iters - 1 + G20_READOUT
    stim.comment(f"decode time of {iters} iterations {decode_time(code, iters)}, "
                 f"{iters - 1} cycles for the rule decision, readout {G20_READOUT}")
    stim.cmd("latency_bound", f"{desc.tag:08X}", limit)


def test_et_g20(stim):
    stim.setup({0: code_g20(), 1: g20_rows()})
    tag = 0xE2200000
    after_one, frozen, stall = rules(at=1), rules(frozen=1), rules(stall=1)
    program(stim, after_one, frozen, stall)
    sets = sets_of(after_one, frozen, stall)

    # With one block row the second iteration writes what the first wrote,
    # so only the record and the decode time can show a write after the stop
    # on entry 0. Entry 1 moves its decisions, and its packets show it.
    late_stall = lambda r: r.completion.rule == RULE_STALL and r.completion.iters >= 4  # noqa
    jobs = [(0, 1, stops(RULE_THRESHOLD, 1), 2.0, "after the first iteration"),
            (0, 2, stops(RULE_FROZEN, 2), 2.0, "after the second iteration"),
            (0, 3, stops(RULE_STALL, 3), 1.0, "after the third iteration"),
            (1, 1, stops(RULE_THRESHOLD, 1), 3.0, "after the first iteration"),
            (1, 3, late_stall, 3.0, "after a later iteration")]
    for number, (entry, et_set, want, snr, note) in enumerate(jobs):
        code = stim.codes[entry][0]
        for seed in range(100 * number, 100 * number + 100):
            desc, frame = frame_job(code, entry, tag + 1 + number, number, snr, seed,
                                    et_set=et_set, cap=31)
            result = run_job(desc, code, True, frame, stim.offset, stim.build, et_sets=sets)
            if want(result) and (entry == 0 or differs_after(stim, entry, desc, frame,
                                                             result.completion.iters)):
                break
        else:
            raise RuntimeError(f"no frame for job {tag + 1 + number:08X}")
        result = run(stim, desc, frame, want, f"entry {entry}, {snr} dB, cap 31, {note}")
        g20_bound(stim, desc, result)
        stim.cmd("wait_cpl", stim.jobs)
    stim.check_counters()


# =============================================================================
# GF(32)
# =============================================================================

def gf32_job(stim, entry, want, seeds, snr, sets, tag, slot, **fields):
    fields.setdefault("s", GF32_SHORTENED)
    return find(stim, entry, want, seeds, snr, sets, tag, slot, **fields)


def test_et_gf32(stim):
    stim.setup({0: load_code("gf32_n928")})
    tag = 0xE3200000
    stall, threshold, frozen = rules(stall=2), rules(at=4, above=100), rules(frozen=3)
    program(stim, stall, threshold, frozen)
    sets = sets_of(stall, threshold, frozen)
    jobs = [(1, lambda r: r.completion.rule == RULE_STALL, 10.0, {}, "stall at 10 dB"),
            (2, stops(RULE_THRESHOLD, 4), 11.0, {}, "threshold at 11 dB"),
            (3, stops(RULE_FROZEN, 3), None, dict(p=64), "frozen, two punctured columns"),
            (2, stops(RULE_THRESHOLD, 4), 11.0, dict(nc=2), "threshold, nc 2"),
            (1, ends(OK, 2, None), 12.5, {}, "stall set, converges")]
    for number, (et_set, want, snr, fields, note) in enumerate(jobs):
        desc, frame = gf32_job(stim, 0, want, range(10 * number, 10 * number + 20), snr, sets,
                               tag + 1 + number, number, et_set=et_set, **fields)
        run(stim, desc, frame, want, note)
    stim.cmd("wait_cpl", stim.jobs)

    stim.comment("threshold at iteration 1, the check-only pass succeeds")
    first = rules(at=1)
    program(stim, first)
    sets = sets_of(first, threshold, frozen)
    want = stops(RULE_THRESHOLD, 1, ok=True)
    desc, frame = gf32_job(stim, 0, want, range(40), 12.5, sets, tag + 8, 0, et_set=1)
    run(stim, desc, frame, want, "I_T 1")
    stim.check_counters()


def test_et_switch(stim):
    stim.setup({0: load_code("gf32_n928"), 1: load_code("gf4_n3888"),
                2: load_code("gf4_z16_mb2")})
    tag = 0xE5300000
    stall, threshold, frozen = rules(stall=1), rules(at=3), rules(frozen=1, stall=3)
    program(stim, stall, threshold, frozen)
    sets = sets_of(stall, threshold, frozen)
    stim.comment("frames back to back, alternating q, each stopped by a rule")
    jobs = [(0, 2, 10.0, dict(s=GF32_SHORTENED)), (1, 1, 6.0, {}), (0, 3, None,
            dict(s=GF32_SHORTENED, p=64)), (2, 2, 2.0, {}), (0, 1, 11.0, dict(s=GF32_SHORTENED)),
            (1, 3, None, PUNCTURED), (0, 2, 11.0, dict(s=GF32_SHORTENED, nc=2))]
    want = lambda r: r.completion.rule != RULE_NONE  # noqa: E731
    for number, (entry, et_set, snr, fields) in enumerate(jobs):
        desc, frame = find(stim, entry, want, range(20 * number, 20 * number + 20), snr, sets,
                           tag + 1 + number, number % 8, et_set=et_set, **fields)
        run(stim, desc, frame, want, f"q {stim.codes[entry][0].q}, {snr} dB")
    stim.check_counters()


# =============================================================================
# Urgent job, reset and register writes
# =============================================================================

def test_et_urgent(stim):
    code, small = stim.setup_codes("gf4_n3888", "gf4_z16_mb2")
    has_harq = stim.build.has_harq
    store = HarqStore()
    tag = 0xE0A00000
    stop_at = 12
    late = rules(at=stop_at)
    program(stim, late)
    sets = sets_of(late)

    def job(desc, frame, ring=NORMAL, note="", status=None):
        if has_harq:
            return harq_job(stim, store, desc, frame, ring, note)
        return plain_job(stim, desc, frame, ring, note, status)

    # Context 0 decodes a job that the threshold stops, context 1 holds a
    # loaded cap-31 job, then the urgent frame comes
    busy, frame = find(stim, 0, stops(RULE_THRESHOLD, stop_at), range(20), 5.0, sets, tag + 1,
                       0, et_set=1, cap=31)
    result = job(busy, frame, note=f"threshold at {stop_at}, in progress when the urgent job "
                 "arrives")
    if not stops(RULE_THRESHOLD, stop_at)(result):
        raise AssertionError("the decode in progress is not stopped by the rule")
    loaded, frame = frame_job(code, 0, tag + 2, 1, 8.0, 2, cap=31, et_disable=True)
    job(loaded, frame, note="loaded, preempted by the urgent job",
        status=None if has_harq else PREEMPTED)
    stim.cmd("wait", 600)

    # The decode in progress stops at iteration 12, so it is bounded as a job
    # capped there, plus a cycle per iteration for the rule decision
    limit = decode_time(code, stop_at) + stop_at - 1 + URGENT_MARGIN
    own = decode_time(small, 1)
    written = stim.jobs + 1 - (1 if has_harq else 0)
    urgent = Descriptor(tag=tag + 3, slot=3, seq=3, code=1, e=small.n, nc=1, cap=1)
    urgent_frame = noisy_frame(small, codeword(small, random.Random(3)), None, 3)
    job(urgent, urgent_frame, URGENT, "urgent while both contexts are busy")
    window = len(frame_beats(small.q, urgent_frame)) + limit + own + ALLOWANCE
    stim.comment(f"urgent record within {window} cycles of its frame")
    stim.cmd("wait", window)
    stim.cmd("check_cpl", written)
    urgent_bound(stim, urgent.tag, limit, own)
    stim.cmd("wait_cpl", stim.jobs)
    stim.check_counters()


def tiny_code():
    """GF(4), Z = 8, two blocks: 16 symbols, one input beat."""
    code = Code(4, 8, 2, 1)
    code.blocks[(0, 0)] = (3, 2)
    code.blocks[(0, 1)] = (0, 1)
    return code


def test_et_reset(stim):
    codes = {0: load_code("gf4_n3888"), 1: tiny_code()}
    stim.setup(codes)
    tag = 0xE8E00000
    late, other = rules(at=20), rules(stall=4, frozen=5)
    program(stim, late, other)
    sets = sets_of(late, other)
    desc, frame = find(stim, 0, stops(RULE_THRESHOLD, 20), range(20), 5.0, sets, tag + 1, 0,
                       et_set=1, cap=31)
    stim.job(desc, frame, note="threshold at 20, abandoned by the reset", expect=False)
    stim.cmd("wait_input", len(frame_beats(4, frame)))
    stim.cmd("wait", 600)
    stim.rd(0x0008, 0, 0x2)

    # Reset, then an ET_SET1 write, an ET_SET2 read and the one-beat frame of
    # the next job, all at the first edge that may take them
    first = rules(at=1)
    tiny, tiny_frame = find(stim, 1, stops(RULE_THRESHOLD, 1), range(40), 2.0,
                            sets_of(first), tag + 2, 1, et_set=1)
    stim.reset(3)
    stim.comment("reset in the decode, then transfers at the first edge")
    [beat] = frame_beats(4, tiny_frame)
    stim.cmd("first_edge", f"{REG_ET_SET[0]:04X}", f"{first.word():08X}", f"{REG_ET_SET[1]:04X}",
             "00000000", "FFFFFFFF", f"{tiny.tuser:02X}")
    stim.cmd(1, f"{beat:0128X}")
    stim.et_sets[0] = first.word()
    stim.rd(REG_ET_SET[0], first.word())
    stim.rd(REG_ET_SET[2], 0)
    stim.setup(codes, reset=0)
    stim.post(tiny, 1)
    result = stim.expect_job(tiny, tiny_frame, note="frame taken at the first edge")
    if not stops(RULE_THRESHOLD, 1)(result):
        raise AssertionError("the job after the reset is not stopped by the rule")
    stim.cmd("wait_cpl", stim.jobs)

    stim.comment("the abandoned frame again")
    program(stim, first, other, late)
    again = Descriptor(**{**desc.__dict__, "tag": tag + 3, "seq": 3, "et_set": 3})
    run(stim, again, frame, stops(RULE_THRESHOLD, 20), "threshold at 20 after the reset")
    stim.check_counters()


def test_et_set_write(stim):
    team_setup(stim)
    tag = 0xE5E00000
    stim.comment("ET_SET registers: reset value, settings bits only, read back")
    for number in range(3):
        stim.rd(REG_ET_SET[number], 0)
        stim.wr(REG_ET_SET[number], 0xFFFFFFFF)
        stim.rd(REG_ET_SET[number], ET_SET_BITS)
    for number, value in enumerate([rules(15, 15, 31, 1023), rules(5, 0, 17, 960),
                                    rules(0, 9, 0, 0)]):
        stim.wr(REG_ET_SET[number], value.word())
        stim.rd(REG_ET_SET[number], value.word())
    stim.rd(REG_OFFSET, stim.offset)

    old, new = rules(at=8), rules(at=3)
    program(stim, old, rules(), rules())
    old_sets, new_sets = sets_of(old), sets_of(new)

    # The write lands while the job decodes, so the job keeps the old set
    # and the next one takes the new one. The frame stops at 8 with the old
    # set and at 3 with the new, so either mistake shows.
    want = both(stops(RULE_THRESHOLD, 8),
                lambda r: r.decode.unsat[2] > 0 and r.completion.iters == 8)
    desc, frame = find(stim, 0, want, range(20), 5.0, old_sets, tag + 1, 0, et_set=1, cap=20)
    run(stim, desc, frame, want, "ET_SET1 written while it decodes")
    stim.cmd("wait_input", len(frame_beats(4, frame)))
    stim.cmd("wait", 100)
    stim.set_rules(1, new)
    stim.rd(REG_ET_SET[0], new.word())
    stim.cmd("check_cpl", stim.jobs - 1)
    again = Descriptor(**{**desc.__dict__, "tag": tag + 2, "slot": 1, "seq": 2})
    run(stim, again, frame, stops(RULE_THRESHOLD, 3), "the next job takes the new set",
        et_sets=new_sets)
    stim.check_counters()


# =============================================================================
# Random rule sets at low Es/N0
# =============================================================================

def random_rules(rng):
    return rules(stall=rng.choice([0, 0, rng.randrange(1, 16), rng.randrange(1, 4)]),
                 frozen=rng.choice([0, 0, rng.randrange(1, 16), rng.randrange(1, 4)]),
                 at=rng.choice([0, rng.randrange(1, 32), rng.randrange(1, 8)]),
                 above=rng.choice([0, rng.randrange(1024), rng.randrange(400)]))


def random_case(stim, entry, snrs, shapes, tag, seed, batches=2, jobs=8):
    rng = random.Random(seed)
    code = stim.codes[entry][0]
    for batch in range(batches):
        program(stim, *(random_rules(rng) for _ in range(3)))
        for number in range(jobs):
            snr = rng.choice(snrs)
            fields = dict(rng.choice(shapes))
            desc, frame = frame_job(code, entry, tag + jobs * batch + number, number,
                                    snr, rng.randrange(1 << 30), et_set=rng.randrange(4),
                                    nc=rng.choice([1, 2]), cap=rng.randrange(1, 17),
                                    et_disable=rng.random() < 0.2, **fields)
            stim.job(desc, frame, note=f"{snr} dB")
    stim.cmd("wait_cpl", stim.jobs)
    stim.check_counters()


def test_et_random_gf4(stim):
    team_setup(stim)
    stim.cmd("sink", 80)
    random_case(stim, 0, [4.0, 5.0, 6.0, 7.0, 8.0, 9.0], [{}, {}, PUNCTURED, dict(e=3000)],
                0xE4A00000, 0xE4A)


def test_et_random_gf32(stim):
    stim.setup({0: load_code("gf32_n928")})
    stim.cmd("gaps", 80)
    shortened = dict(s=GF32_SHORTENED)
    random_case(stim, 0, [9.0, 10.0, 11.0, 11.5, 12.0, 12.5],
                [shortened, shortened, dict(s=GF32_SHORTENED, p=64), dict(s=GF32_SHORTENED,
                                                                          e=700)],
                0xE3A00000, 0xE3A)


# GF(32) cases need the default build
for test in (test_et_gf32, test_et_switch, test_et_random_gf32):
    test.only_build = "default"

ET_TESTS = {
    "et_stall": test_et_stall,
    "et_threshold": test_et_threshold,
    "et_frozen": test_et_frozen,
    "et_precedence": test_et_precedence,
    "et_g20_rules": test_et_g20,
    "et_gf32": test_et_gf32,
    "et_switch": test_et_switch,
    "et_urgent": test_et_urgent,
    "et_reset": test_et_reset,
    "et_set_write": test_et_set_write,
    "et_random_gf4": test_et_random_gf4,
    "et_random_gf32": test_et_random_gf32,
}
