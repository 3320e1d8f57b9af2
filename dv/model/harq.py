# =============================================================================
# harq.py : HARQ processes and combining rate recovery
# =============================================================================

from dataclasses import dataclass, field as dc_field

from .block import (DEFAULT_BUILD, DESC_INVALID, FRAME_LENGTH, VECTORS_PER_BEAT, Completion,
                    JobResult, decoded_completion, descriptor_refusal, job_rules, output_beats,
                    run_job)
from .checknode import COST_MAX, normalize
from .decoder import decode
from .ratematch import frame_positions, symbol

PROCESSES = 8


@dataclass
class Process:
    valid: bool = False
    q: int = 0
    z: int = 0
    n: int = 0
    vectors: list = dc_field(default_factory=list)


class HarqStore:
    """The eight processes of the default build, one per decode slot."""

    def __init__(self):
        self.processes = [Process() for _ in range(PROCESSES)]

    def reset(self):
        self.__init__()

    def clear(self, mask):
        for slot in range(PROCESSES):
            if mask >> slot & 1:
                self.processes[slot].valid = False

    def status_word(self):
        return sum(1 << slot for slot, proc in enumerate(self.processes) if proc.valid)

    def start(self, slot, code, combine):
        """Start vectors of a frame (None for zero vectors) and its harq_reset bit."""
        proc = self.processes[slot]
        if not combine:
            return None, False
        if proc.valid and proc.q == code.q and proc.z == code.z and proc.n == code.n:
            return proc.vectors, False
        return None, True


def combine(code, frame, k0, s, p, start=None):
    """Mother-code vectors after adding a frame to the start vectors."""
    q = code.q
    zero = [0] * q
    certain = [0] + [COST_MAX] * (q - 1)
    acc = [list(zero) if start is None else list(start[n]) for n in range(code.n)]
    for n, vec in zip(frame_positions(code, len(frame), k0, s, p), frame):
        acc[n] = normalize([a + b for a, b in zip(acc[n], normalize(list(vec)))])
    for n in range(code.km - s, code.km):
        acc[n] = list(certain)
    return acc


def frame_length_ok(q, desc, frame):
    per_beat = VECTORS_PER_BEAT[q]
    return -(-len(frame) // per_beat) == -(-desc.e // per_beat)


def run_harq_job(desc, code, valid, frame, offset, store, build=DEFAULT_BUILD, check=True,
                 et_sets=(0, 0, 0)):
    """One decode job of the default build, reading and writing its process."""
    if not build.has_harq:
        return run_job(desc, code, valid, frame, offset, build, check, et_sets)
    if descriptor_refusal(desc, code, valid, build) is not None:
        return JobResult(Completion(desc.tag, DESC_INVALID, desc.slot, desc.seq), [])

    proc = store.processes[desc.slot]
    start, harq_reset = store.start(desc.slot, code, desc.harq_combine)
    if not frame_length_ok(code.q, desc, frame):
        proc.valid = False
        return JobResult(Completion(desc.tag, FRAME_LENGTH, desc.slot, desc.seq,
                                    harq_reset=harq_reset), [])

    vectors = combine(code, frame, desc.k0, desc.s, desc.p, start)
    store.processes[desc.slot] = Process(True, code.q, code.z, code.n, [list(v) for v in vectors])

    app = [symbol(list(v)) for v in vectors]
    result = decode(code, app, desc.nc, desc.cap, desc.et_disable, offset,
                    rules=job_rules(desc, et_sets))
    if check and result.ok and not code.galois_check(result.decisions):
        raise AssertionError("decode reported success on a word that is not a codeword")
    decisions = result.decisions[:code.km - desc.s]
    cpl = decoded_completion(desc, result, harq_reset=harq_reset)
    return JobResult(cpl, output_beats(code.q, decisions), decisions, result)
