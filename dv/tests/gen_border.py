# =============================================================================
# gen_border.py : encode frames at the border of the stream intake
# =============================================================================

import os
import random
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, ".."))

from model.block import OK, Descriptor  # noqa: E402
from model.encode import info_beats, run_encode_job  # noqa: E402
from model.harq import HarqStore, run_harq_job  # noqa: E402
from model.ratematch import buffer_length  # noqa: E402
from gen_harq import (CPL_RING, GF32_SHORTENED, NORMAL, REG_FRAME_TIMEOUT,  # noqa: E402
                      REG_ID, RING_HEAD, DEFAULT_TIMEOUT, codeword, describe, encode_frame,
                      expect, load_code, noisy_frame, only, ring_reg)
from gen_soak import random_staircase  # noqa: E402

SNR = {4: 7.0, 32: 12.0}


def small_gf32():
    return random_staircase(32, 8, 4, 2, 0xB032)


def enc_time(code, s):
    """T_enc of the specification, in cycles at the ports."""
    width = {4: 2, 32: 5}[code.q]
    column = max(code.mb, -(-code.z * width // 256))
    out_beats = -(-(code.n - s) * width // 256)
    return (code.nb - code.mb) * column + 3 * code.mb + out_beats + 22


# =============================================================================
# Jobs
# =============================================================================

class Item:
    """One job of a batch: its descriptor, result and frame sender."""

    def __init__(self, desc, result, send, encode, note):
        self.desc = desc
        self.result = result
        self.send = send
        self.encode = encode
        self.note = note

    @property
    def packet(self):
        return bool(self.result.beats)


class Batch:
    """Jobs of distinct slots, posted together and then sent back to back."""

    def __init__(self, stim, store, rng):
        self.stim = stim
        self.store = store
        self.rng = rng
        self.items = []
        self.seq = [0] * 16
        self.tag = 0xB0000000
        self.fetched = 0
        self.records = 0

    def next_desc(self, slot, entry, **fields):
        self.seq[slot] = (self.seq[slot] + 1) % 16
        self.tag += 1
        return Descriptor(tag=self.tag, slot=slot, seq=self.seq[slot], code=entry, **fields)

    def free_slot(self, encode):
        used = {item.desc.slot for item in self.items}
        for slot in range(8, 16) if encode else range(8):
            if slot not in used:
                return slot
        return None

    def encode(self, entry, s=0, beats=None, note="encode"):
        """Encode job. `beats` gives a wrong frame length."""
        slot = self.free_slot(True)
        if slot is None:
            self.flush()
            slot = self.free_slot(True)
        code, valid = self.stim.codes[entry]
        k = max(code.km - s, 1)
        info = [self.rng.randrange(code.q) for _ in range(k)]
        desc = self.next_desc(slot, entry, e=0, s=s, encode=True)
        count = beats if beats is not None else len(info_beats(code.q, info))
        result = run_encode_job(desc, code, valid, info, count, self.stim.build)

        def send():
            encode_frame(self.stim, desc, info, code.q, beats)

        if beats is not None:
            note = f"{note}, frame of {beats} beats"
        self.items.append(Item(desc, result, send, True, note))
        return result

    def decode(self, entry, cap=2, note="decode"):
        slot = self.free_slot(False)
        if slot is None:
            self.flush()
            slot = self.free_slot(False)
        code, valid = self.stim.codes[entry]
        s = GF32_SHORTENED if (code.q, code.n) == (32, 928) else 0
        desc = self.next_desc(slot, entry, e=buffer_length(code, s, 0), s=s, nc=1, cap=cap)
        frame = noisy_frame(code, codeword(code, self.rng, s), SNR[code.q], self.tag, s=s)
        result = run_harq_job(desc, code, valid, frame, self.stim.offset, self.store,
                              self.stim.build)

        def send():
            self.stim.frame(desc, frame, code.q)

        self.items.append(Item(desc, result, send, False, note))
        return result

    def flush(self, busy_wait=False, settle=0):
        """Post every descriptor, wait for their reads and `settle` cycles,
        then queue the frames back to back and check that each met the one
        before. With busy_wait, every valid encode frame must wait until the
        encoder has sent the packet of the job before."""
        if not self.items:
            return
        stim = self.stim
        for item in self.items:
            describe(stim, item.desc, item.result, item.note)
            stim.post(item.desc, NORMAL)
        self.fetched += len(self.items)
        stim.cmd("wait_fetch", self.fetched)
        if settle:
            stim.cmd("wait", settle)
        for item in self.items:
            item.send()
            expect(stim, item.result)
        for before, after in zip(self.items, self.items[1:]):
            stim.cmd("adjacent", f"{before.desc.tuser:02X}", f"{after.desc.tuser:02X}")

        encodes = [item for item in self.items if item.encode and item.packet]
        for before, after in zip(encodes, encodes[1:] if busy_wait else []):
            stim.cmd("frame_after", f"{before.desc.tag:08X}", f"{after.desc.tag:08X}")
        stim.cmd("wait_cpl", stim.jobs)
        self.records += len(self.items)
        self.items = []

        # Every record is read, so the completion ring never fills
        stim.wr(ring_reg(CPL_RING, RING_HEAD), self.records % stim.cpl_size)


def border_setup(stim, names, seed):
    codes = {}
    for entry, name in enumerate(names):
        codes[entry] = small_gf32() if name == "small_gf32" else load_code(name)
    stim.setup(codes)
    return Batch(stim, HarqStore(), random.Random(seed))


# =============================================================================
# Directed borders
# =============================================================================

TEAM4, TEAM32, SMALL, TINY = range(4)


def test_enc_border_pairs(stim):
    """Pairs of frames back to back at the stream head, encode frames of
    both kinds of length error among them."""
    batch = border_setup(stim, ["gf4_n3888", "gf32_n928", "gf4_z16_mb2", "gf4_z8_mb1"], 0xB001)
    team4 = stim.codes[TEAM4][0]
    team32 = stim.codes[TEAM32][0]
    stim.cmd("sink", 50)
    stim.cmd("gaps", 70)
    stim.cmd("border_gaps", 100)

    # Decode frames behind encode frames, encode frames while the encoder is busy
    batch.encode(TEAM4)
    batch.decode(SMALL, note="decode behind an encode")
    batch.encode(TINY)
    batch.encode(TINY, note="encode while the encoder is busy")
    batch.encode(TEAM32, GF32_SHORTENED)
    batch.decode(TINY, cap=1)
    batch.encode(SMALL)
    batch.decode(TEAM32)
    batch.encode(TEAM4, note="encode behind a decode")
    batch.encode(SMALL)
    batch.flush()

    # TLAST early, then a valid frame of either kind
    batch.encode(TEAM4, beats=13)
    batch.encode(TEAM4)
    batch.encode(TEAM4, beats=1)
    batch.decode(TINY, cap=1, note="decode behind an early TLAST")
    batch.encode(TEAM32, GF32_SHORTENED, beats=6)
    batch.decode(SMALL)
    batch.encode(TEAM32, GF32_SHORTENED, beats=1)
    batch.encode(TINY)
    batch.encode(TEAM4, beats=13)
    batch.encode(TEAM32, GF32_SHORTENED)
    batch.flush()

    # TLAST late
    batch.encode(TEAM4, beats=15)
    batch.encode(SMALL)
    batch.encode(TINY, beats=2)
    batch.decode(SMALL, note="decode behind a late TLAST")
    batch.encode(SMALL, beats=3)
    batch.encode(TINY)
    batch.encode(TEAM32, GF32_SHORTENED, beats=8)
    batch.decode(TINY, cap=1)
    batch.encode(TEAM4, beats=20)
    batch.encode(TEAM4)
    batch.flush()

    # Errors back to back, an invalid encode among them, then the extremes of S
    batch.encode(TEAM4, beats=15)
    batch.encode(TEAM4, beats=13)
    batch.encode(TEAM4, s=team4.km, note="S = Km, invalid")
    batch.encode(TEAM4, s=team4.km - 1, note="one information symbol")
    batch.encode(TEAM32, s=0, beats=11)
    batch.decode(TINY, cap=1)
    batch.encode(TEAM32, s=team32.km - 1)
    batch.encode(TINY, beats=3)
    batch.decode(SMALL)
    batch.encode(TEAM32, s=0)
    batch.flush()

    stim.cmd("sink", 100)
    stim.cmd("gaps", 100)
    stim.check_counters()


# =============================================================================
# Random borders
# =============================================================================

def random_border(stim, names, seed, rounds, size):
    batch = border_setup(stim, names, seed)
    rng = random.Random(seed + 1)
    stim.cmd("border_gaps", 100)
    for _ in range(rounds):
        stim.cmd("sink", rng.choice([25, 50, 80, 100]))
        stim.cmd("gaps", rng.choice([40, 70, 90, 100]))
        for _ in range(size):
            entry = rng.randrange(len(names))
            code = stim.codes[entry][0]
            width = {4: 2, 32: 5}[code.q]
            roll = rng.random()
            if roll < 0.2:
                batch.decode(entry, cap=rng.choice([1, 2]))
                continue
            if code.q == 32 and code.n == 928:
                s = rng.choice([GF32_SHORTENED, GF32_SHORTENED, 0, rng.randrange(code.km)])
            else:
                s = rng.choice([0, 0, rng.randrange(code.km), code.km - 1])
            want = -(-(code.km - s) * width // 512)
            beats = None
            if roll < 0.35 and want > 1:
                beats = rng.randrange(1, want)
            elif roll < 0.5:
                beats = want + rng.randrange(1, 4)
            batch.encode(entry, s, beats)
        batch.flush()
    stim.cmd("sink", 100)
    stim.cmd("gaps", 100)
    stim.check_counters()


def test_enc_border_random_gf4(stim):
    random_border(stim, ["gf4_n3888", "gf4_z16_mb2", "gf4_z8_mb1"], 0xB100, 4, 12)


def test_enc_border_random_small(stim):
    random_border(stim, ["gf4_z16_mb2", "gf4_z8_mb1"], 0xB700, 6, 14)


def test_enc_border_random_gf32(stim):
    if only(stim, "default"):
        return
    random_border(stim, ["gf32_n928", "small_gf32", "gf4_z8_mb1"], 0xB200, 4, 12)


# =============================================================================
# Encoder throughput
# =============================================================================

def test_enc_tput(stim):
    """Encode jobs with both streams always ready and no decode. Two jobs
    of each code run alone, the first with its frame right behind the read
    of its descriptor and the second 32 cycles after it. A batch then runs
    back to back, whose first job is alone too. Each job alone must end
    within T_enc of its first beat or of the second edge after its
    descriptor is taken, whichever is later, and each packet end within
    T_enc of the one before."""
    if only(stim, "default"):
        return
    batch = border_setup(stim, ["gf4_n3888", "gf32_n928", "gf4_z16_mb2", "gf4_z8_mb1"], 0xB300)
    stim.cmd("border_gaps", 100)
    for entry, s, count, label in [(TEAM4, 0, 6, "enc_gf4_team"),
                                   (TEAM32, GF32_SHORTENED, 6, "enc_gf32_team"),
                                   (SMALL, 0, 4, "enc_gf4_z16"), (TINY, 0, 4, "enc_gf4_z8")]:
        code = stim.codes[entry][0]
        bound = enc_time(code, s)
        stim.comment(f"{label}: T_enc {bound} cycles")

        # Jobs alone
        alone = []
        for settle in [0, 32]:
            result = batch.encode(entry, s, note=f"alone, at most {bound} cycles")
            assert result.completion.status == OK
            alone.append(result.completion.tag)
            batch.flush(settle=settle)

        # Back to back
        tags = []
        for _ in range(count):
            result = batch.encode(entry, s, note=f"back to back, at most {bound} cycles apart")
            assert result.completion.status == OK
            tags.append(result.completion.tag)
        batch.flush()
        alone.append(tags[0])

        for number, tag in enumerate(alone):
            stim.cmd("measure_enc", f"{label}_alone{number}", f"{tag:08X}", bound)
        stim.cmd("measure_enc_pairs", f"{label}_pairs", f"{tags[0]:08X}", f"{tags[-1]:08X}",
                 bound)
    stim.check_counters()


def test_enc_busy_wait(stim):
    """Encode frames back to back, each of which must wait at the stream
    head from its second beat until the encoder has sent the packet of the
    job before."""
    if only(stim, "default"):
        return
    batch = border_setup(stim, ["gf4_n3888", "gf32_n928", "gf4_z16_mb2", "gf4_z8_mb1"], 0xB600)
    stim.cmd("border_gaps", 100)
    stim.cmd("sink", 60)
    for entry in (TEAM4, TEAM32, SMALL, TINY):
        for _ in range(3):
            batch.encode(entry, GF32_SHORTENED if entry == TEAM32 else 0)
        batch.flush(busy_wait=True)
    stim.cmd("sink", 100)
    stim.check_counters()


# =============================================================================
# Output order
# =============================================================================

def test_enc_out_order(stim):
    """Encode and decode packets held together by the sink and then sent in
    the order their jobs became ready."""
    if only(stim, "default"):
        return
    batch = border_setup(stim, ["gf4_n3888", "gf32_n928", "gf4_z16_mb2", "gf4_z8_mb1"], 0xB400)
    stim.cmd("order")

    def ready_in_turn(steps, settle):
        """steps: (kind, entry, cap, wait after its frame)."""
        stim.cmd("sink", 0)
        for kind, entry, cap, wait in steps:
            if kind == "enc":
                batch.encode(entry, s=GF32_SHORTENED if entry == TEAM32 else 0)
            else:
                batch.decode(entry, cap=cap)
        items = list(zip(batch.items, [step[3] for step in steps]))
        batch.items = []
        for item, _ in items:
            describe(stim, item.desc, item.result, item.note)
            stim.post(item.desc, NORMAL)
        batch.fetched += len(items)
        stim.cmd("wait_fetch", batch.fetched)
        for item, wait in items:
            item.send()
            expect(stim, item.result)
            if wait:
                stim.cmd("wait", wait)
        stim.cmd("wait", settle)
        stim.cmd("check_cpl", stim.jobs - len(items))
        stim.cmd("sink", 100)
        stim.cmd("wait_cpl", stim.jobs)

    # Decode ready first, then the encode
    ready_in_turn([("dec", TINY, 1, 300), ("enc", TEAM4, 0, 0)], 400)
    # Encode ready while a long decode runs
    ready_in_turn([("enc", TEAM4, 0, 0), ("dec", TEAM4, 10, 0)], 1500)
    # Context 0, the encoder and context 1 ready in turn
    ready_in_turn([("dec", TINY, 1, 300), ("enc", TEAM32, 0, 300), ("dec", SMALL, 2, 0)], 600)
    # A short encode just ahead of a short decode
    ready_in_turn([("enc", TINY, 0, 0), ("dec", SMALL, 2, 0)], 600)
    stim.check_counters()


# =============================================================================
# Reset inside an encode frame
# =============================================================================

def first_edge_encode(stim, batch, entry, after_reset=()):
    """Reset, then a write, a read and a one-beat encode frame at the first
    edge that may take them. The job is posted after the setup, so its
    frame waits at the stream head until then."""
    code = stim.codes[entry][0]
    info = [batch.rng.randrange(code.q) for _ in range(code.km)]
    [beat] = info_beats(code.q, info)
    desc = batch.next_desc(9, entry, e=0, encode=True)
    stim.reset(3)
    stim.cmd("first_edge", f"{REG_FRAME_TIMEOUT:04X}", f"{DEFAULT_TIMEOUT:08X}",
             f"{REG_ID:04X}", f"{stim.build.id_word:08X}", "FFFFFFFF", f"{desc.tuser:02X}")
    stim.cmd(1, f"{beat:0128X}")
    for line in after_reset:
        stim.cmd(*line.split())
    stim.tail = [0, 0, 0]
    stim.setup({number: stim.codes[number][0] for number in stim.codes}, reset=0)
    batch.store = HarqStore()
    batch.records = 1
    result = run_encode_job(desc, code, stim.codes[entry][1], info, 1, stim.build)
    describe(stim, desc, result, "frame taken at the first edge after the reset")
    stim.post(desc, NORMAL)
    batch.fetched += 1
    expect(stim, result)
    stim.cmd("wait_cpl", stim.jobs)


def cut_encode(stim, batch, slot, note, lines):
    """A team GF(4) encode job cut by the next reset. Without an encoder the
    job is invalid and ends when its frame starts, so its record is waited
    for before the reset."""
    code = stim.codes[TEAM4][0]
    info = [batch.rng.randrange(4) for _ in range(code.km)]
    desc = batch.next_desc(slot, TEAM4, e=0, encode=True)
    result = run_encode_job(desc, code, True, info, build=stim.build)
    stim.post(desc, NORMAL)
    batch.fetched += 1
    if result.completion.status == OK:
        stim.comment(f"job {desc.tag:08X} {note}, no record")
    else:
        describe(stim, desc, result, "no encoder")
        expect(stim, result)
    for line in lines[:-1]:
        stim.cmd(*line.split())
    encode_frame(stim, desc, info, 4)
    stim.cmd(*lines[-1].split())
    if result.completion.status != OK:
        stim.cmd("wait_cpl", stim.jobs)


def test_enc_reset_edge(stim):
    batch = border_setup(stim, ["gf4_n3888", "gf32_n928", "gf4_z16_mb2", "gf4_z8_mb1"], 0xB500)

    # A reset after six beats of a 14-beat encode frame
    cut_encode(stim, batch, 8, "cut by the reset after six beats", ["gaps 40", "wait_input 6"])
    stim.cmd("gaps", 100)
    first_edge_encode(stim, batch, TINY)

    # Then frames back to back on the encoder
    stim.cmd("border_gaps", 100)
    batch.encode(TEAM4)
    batch.encode(TINY)
    batch.decode(SMALL)
    batch.encode(TEAM4, beats=13)
    batch.encode(TEAM32, GF32_SHORTENED)
    batch.flush()

    # A reset while the encoder holds a packet that the sink refuses
    cut_encode(stim, batch, 10, "packet held by the sink and cut by the reset",
               ["sink 0", "wait_input 14"])
    stim.cmd("wait", 300)
    first_edge_encode(stim, batch, SMALL, ["sink 100"])

    # A reset just after an encode frame's last beat
    cut_encode(stim, batch, 11, "cut by the reset just after its frame", ["wait_input 14"])
    first_edge_encode(stim, batch, TINY)

    batch.encode(TEAM4)
    batch.encode(SMALL)
    batch.flush()
    stim.check_counters()


BORDER_TESTS = {
    "enc_border_pairs": test_enc_border_pairs,
    "enc_border_random_gf4": test_enc_border_random_gf4,
    "enc_border_random_small": test_enc_border_random_small,
    "enc_border_random_gf32": test_enc_border_random_gf32,
    "enc_tput": test_enc_tput,
    "enc_busy_wait": test_enc_busy_wait,
    "enc_out_order": test_enc_out_order,
    "enc_reset_edge": test_enc_reset_edge,
}
