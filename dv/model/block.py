# =============================================================================
# block.py : descriptors, frames, output packets and completion records
# =============================================================================

from dataclasses import dataclass

from .decoder import NO_RULES, RULE_NONE, EtRules, decode
from .ratematch import buffer_length, recover

# Status codes
OK = 0
DECODE_FAIL = 1
DESC_INVALID = 2
FRAME_LENGTH = 3
FRAME_MISSING = 4
PREEMPTED = 5
STOP_STALL = 6
STOP_THRESHOLD = 7
STOP_FROZEN = 8

# Status of a decode stopped by rule r (1 to 3) with some check unsatisfied
RULE_STATUS_BASE = STOP_STALL - 1
DECODED = (OK, DECODE_FAIL, STOP_STALL, STOP_THRESHOLD, STOP_FROZEN)
FAILED = (DECODE_FAIL, STOP_STALL, STOP_THRESHOLD, STOP_FROZEN)
ERRORS = (DESC_INVALID, FRAME_LENGTH, FRAME_MISSING, PREEMPTED)

# Identification register, release 1.1
ID_MAGIC = 0xE7
ID_VERSION = 0x11

E_MAX = 16384
LLR_BEAT_BITS = 512
OUT_BEAT_BITS = 256
VECTORS_PER_BEAT = {4: 16, 32: 2}
SYMBOL_BITS = {4: 2, 32: 5}


@dataclass
class Build:
    has_gf32: bool = True
    has_harq: bool = True
    has_enc: bool = True

    @property
    def id_word(self):
        features = int(self.has_enc) << 2 | int(self.has_harq) << 1 | int(self.has_gf32)
        return ID_MAGIC << 24 | ID_VERSION << 16 | features


DEFAULT_BUILD = Build()
MIN_BUILD = Build(False, False, False)


# =============================================================================
# Descriptor
# =============================================================================

@dataclass
class Descriptor:
    tag: int
    slot: int
    seq: int
    code: int
    e: int
    k0: int = 0
    s: int = 0
    p: int = 0
    nc: int = 1
    cap: int = 10
    et_disable: bool = False
    encode: bool = False
    harq_combine: bool = False
    et_set: int = 0

    def pack(self):
        return (self.tag & 0xFFFFFFFF
                | (self.slot & 0xF) << 32
                | (self.seq & 0xF) << 36
                | (self.code & 0xF) << 40
                | int(self.encode) << 44
                | int(self.harq_combine) << 45
                | int(self.et_disable) << 46
                | (self.nc & 0x3) << 48
                | (self.et_set & 0x3) << 50
                | (self.cap & 0x1F) << 56
                | (self.e & 0xFFFF) << 64
                | (self.k0 & 0xFFFF) << 80
                | (self.s & 0xFFFF) << 96
                | (self.p & 0xFFFF) << 112)

    @classmethod
    def unpack(cls, value):
        return cls(tag=value & 0xFFFFFFFF, slot=value >> 32 & 0xF, seq=value >> 36 & 0xF,
                   code=value >> 40 & 0xF, encode=bool(value >> 44 & 1),
                   harq_combine=bool(value >> 45 & 1), et_disable=bool(value >> 46 & 1),
                   nc=value >> 48 & 0x3, et_set=value >> 50 & 0x3, cap=value >> 56 & 0x1F,
                   e=value >> 64 & 0xFFFF, k0=value >> 80 & 0xFFFF, s=value >> 96 & 0xFFFF,
                   p=value >> 112 & 0xFFFF)

    @property
    def tuser(self):
        return (self.seq & 0xF) << 4 | (self.slot & 0xF)


def descriptor_refusal(desc, code, valid, build=DEFAULT_BUILD):
    """None for a valid descriptor, else the rule it breaks. `code` is the entry
    as committed and `valid` its valid bit."""
    if desc.encode and not build.has_enc:
        return "encode without encoder"
    if desc.encode and not 8 <= desc.slot <= 15:
        return "encode slot"
    if not desc.encode and not 0 <= desc.slot <= 7:
        return "decode slot"
    if not valid or code is None:
        return "code entry not valid"
    if code.q == 32 and not build.has_gf32:
        return "q not built"
    if desc.nc not in (1, 2):
        return "nc"
    if desc.cap == 0:
        return "cap"
    if not 1 <= desc.e <= E_MAX:
        return "E"
    if desc.s > code.km - 1:
        return "S"
    if desc.p > code.km - desc.s:
        return "P"
    if desc.k0 > buffer_length(code, desc.s, desc.p) - 1:
        return "k0"
    return None


# =============================================================================
# Streams
# =============================================================================

def frame_beats(q, frame):
    """512-bit beats of a frame of cost vectors."""
    per_beat = VECTORS_PER_BEAT[q]
    width = LLR_BEAT_BITS // per_beat
    beats = []
    for start in range(0, len(frame), per_beat):
        value = 0
        for i, vec in enumerate(frame[start:start + per_beat]):
            word = 0
            for a, cost in enumerate(vec):
                if not 0 <= cost <= 255:
                    raise ValueError("cost out of range")
                word |= cost << (8 * a)
            value |= word << (width * i)
        beats.append(value)
    return beats


def output_beats(q, decisions):
    bits = SYMBOL_BITS[q]
    total = 0
    for i, z in enumerate(decisions):
        total |= z << (bits * i)
    count = -(-len(decisions) * bits // OUT_BEAT_BITS)
    mask = (1 << OUT_BEAT_BITS) - 1
    return [(total >> (OUT_BEAT_BITS * i)) & mask for i in range(count)]


# =============================================================================
# Completion record
# =============================================================================

@dataclass
class Completion:
    tag: int
    status: int
    slot: int
    seq: int
    iters: int = 0
    unsat: bool = False
    harq_reset: bool = False
    latency: int = 0
    rule: int = RULE_NONE
    u_last: int = 0

    def pack(self):
        return (self.tag & 0xFFFFFFFF | (self.status & 0xFF) << 32 | (self.slot & 0xF) << 40
                | (self.seq & 0xF) << 44 | (self.iters & 0x1F) << 48 | int(self.unsat) << 53
                | int(self.harq_reset) << 54 | (self.rule & 0x3) << 56
                | (self.latency & 0xFFFFFFFF) << 64 | (self.u_last & 0x3FF) << 96)


def job_rules(desc, et_sets):
    """Rules of the set the descriptor names, from the three ET_SET words."""
    if not desc.et_set:
        return NO_RULES
    return EtRules.from_word(et_sets[desc.et_set - 1])


def decoded_completion(desc, result, **fields):
    """Record of a decode that ran, from the decoder's result."""
    if result.ok:
        status = OK
    elif result.rule:
        status = RULE_STATUS_BASE + result.rule
    else:
        status = DECODE_FAIL
    return Completion(desc.tag, status, desc.slot, desc.seq, iters=result.iters,
                      unsat=not result.ok, rule=result.rule, u_last=result.u_last, **fields)


@dataclass
class JobResult:
    completion: Completion
    beats: list
    decisions: list = None
    decode: object = None


def run_job(desc, code, valid, frame, offset, build=DEFAULT_BUILD, check=True,
            et_sets=(0, 0, 0)):
    """Completion record and output packet of one job whose frame arrives whole.
    et_sets holds ET_SET1 to ET_SET3 as latched at dispatch."""
    def done(status, **kw):
        return JobResult(Completion(desc.tag, status, desc.slot, desc.seq, **kw), [])

    if descriptor_refusal(desc, code, valid, build) is not None:
        return done(DESC_INVALID)
    if len(frame) != desc.e:
        return done(FRAME_LENGTH)
    app = recover(code, frame, desc.k0, desc.s, desc.p)
    result = decode(code, app, desc.nc, desc.cap, desc.et_disable, offset,
                    rules=job_rules(desc, et_sets))
    if check and result.ok:
        if not code.galois_check(result.decisions):
            raise AssertionError("decode reported success on a word that is not a codeword")
    k = code.km - desc.s
    decisions = result.decisions[:k]
    cpl = decoded_completion(desc, result)
    return JobResult(cpl, output_beats(code.q, decisions), decisions, result)
