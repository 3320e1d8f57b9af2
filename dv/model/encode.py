# =============================================================================
# encode.py : encode jobs, information frames and codeword packets
# =============================================================================

from .block import (DESC_INVALID, DEFAULT_BUILD, FRAME_LENGTH, LLR_BEAT_BITS, OK, SYMBOL_BITS,
                    Completion, JobResult, output_beats)


def encode_refusal(desc, code, valid, build=DEFAULT_BUILD):
    """None for a valid encode descriptor, else the rule it breaks."""
    if not build.has_enc:
        return "encode without encoder"
    if not 8 <= desc.slot <= 15:
        return "encode slot"
    if not valid or code is None:
        return "code entry not valid"
    if code.q == 32 and not build.has_gf32:
        return "q not built"
    if not code.is_staircase():
        return "code not encodable"
    if desc.s > code.km - 1:
        return "S"
    return None


def info_beats(q, info):
    """512-bit beats of an information frame, symbols packed LSB first."""
    bits = SYMBOL_BITS[q]
    total = 0
    for i, value in enumerate(info):
        total |= value << (bits * i)
    count = -(-len(info) * bits // LLR_BEAT_BITS)
    mask = (1 << LLR_BEAT_BITS) - 1
    return [(total >> (LLR_BEAT_BITS * i)) & mask for i in range(count)]


def transmitted(code, word, s):
    """Codeword without its shortened positions, in index order."""
    return [value for n, value in enumerate(word) if not code.km - s <= n < code.km]


def run_encode_job(desc, code, valid, info, beats=None, build=DEFAULT_BUILD):
    """Record and packet of one encode job. `info` holds the K = Km - S
    information symbols, and `beats` gives the frame's beat count when it
    differs from the right one."""
    def done(status):
        return JobResult(Completion(desc.tag, status, desc.slot, desc.seq), [])

    if encode_refusal(desc, code, valid, build) is not None:
        return done(DESC_INVALID)
    k = code.km - desc.s
    want = -(-k * SYMBOL_BITS[code.q] // LLR_BEAT_BITS)
    if len(info) != k:
        raise ValueError("information length")
    if beats is not None and beats != want:
        return done(FRAME_LENGTH)
    word = code.encode(list(info) + [0] * desc.s)
    if not code.galois_check(word):
        raise AssertionError("encoded word fails H")
    sent = transmitted(code, word, desc.s)
    result = JobResult(Completion(desc.tag, OK, desc.slot, desc.seq), output_beats(code.q, sent),
                       sent)
    result.word = word
    return result
