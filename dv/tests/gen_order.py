# =============================================================================
# gen_order.py : completion order behind a full completion ring
# =============================================================================

import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from model.block import DESC_INVALID, FRAME_LENGTH, FRAME_MISSING, Descriptor  # noqa: E402
from model.channel import make_frame  # noqa: E402
from model.encode import run_encode_job  # noqa: E402
from gen_harq import (BACKGROUND, CPL_RING, NORMAL, REG_CTRL, REG_FRAME_TIMEOUT,  # noqa: E402
                      RING_HEAD, URGENT, codeword, describe, encode_frame, expect, ring_reg)

CPL_SIZE = 4
SINK = 40
TIMEOUT = 1500
MIN_TIMEOUT = 600

# Iteration cap of a slow decode, with early termination off
SLOW_CAP = 20

# Cycles from the full ring to the late frames, from there to the first move
# of the head, and between a full ring and each later move
LATE_WAIT = 200
FULL_WAIT = 600
HEAD_STEP = 24

# Kinds of job in a plan. A long frame carries 16 symbols more than E and a
# short one 16 fewer, a refused descriptor has cap 0, and a missing job gets
# no frame. Long frames and late refusals are sent once the ring is full.
LATE = ("long", "refused_late")
REFUSED = ("refused", "refused_late")

# Decode and encode slots of each batch that are not plain jobs. The minimum
# build has no encoder, so its batches are decode jobs only.
DEFAULT_PLANS = [({1: "long", 5: "missing"}, {5: "refused_late"}),
                 ({4: "long", 2: "missing"}, {3: "refused_late"})]
MIN_PLANS = [({0: "slow", 1: "slow", 2: "refused", 3: "slow", 5: "refused", 7: "long"}, {}),
             ({1: "short", 3: "slow", 5: "refused"}, {}),
             ({3: "refused", 6: "refused", 7: "refused"}, {}),
             ({5: "missing", 1: "refused_late", 4: "long"}, {})]


# =============================================================================
# Jobs
# =============================================================================

class OrderJobs:
    """Jobs of the small code. Frames are kept until the batch sends them,
    those of valid jobs first and the late ones once the ring is full."""

    def __init__(self, stim, seed, tag):
        self.stim = stim
        self.rng = random.Random(seed)
        self.tag = tag
        self.code = stim.codes[0][0]
        self.frames = []

    def next_tag(self):
        self.tag += 1
        return self.tag

    def decode(self, slot, seq, ring, kind, cap):
        code = self.code
        if kind == "slow":
            cap = SLOW_CAP
        desc = Descriptor(tag=self.next_tag(), slot=slot, seq=seq, code=0, e=code.n, nc=2,
                          cap=cap, et_disable=cap > 1)
        sent = make_frame(code, codeword(code, self.rng), code.n, 0, 0, 0)
        if kind == "long":
            sent = make_frame(code, codeword(code, self.rng), code.n + 16, 0, 0, 0)
        elif kind == "short":
            sent = make_frame(code, codeword(code, self.rng), code.n - 16, 0, 0, 0)
        elif kind in REFUSED:
            desc.cap = 0
        if kind == "missing":
            result = self.stim.expect_status(desc, FRAME_MISSING, note="no frame is sent")
        else:
            result = self.stim.predict(desc, sent, note=f"ring {ring}, {kind}")
            self.frames.append((kind in LATE, "decode", desc, sent))
            self.stim.expect(result)
            self.stim.results.append(result)
        self.stim.post(desc, ring)
        if kind in ("long", "short"):
            assert result.completion.status == FRAME_LENGTH
        if kind in REFUSED:
            assert result.completion.status == DESC_INVALID

    def encode(self, slot, seq, ring, kind):
        """A refused encode job has S = Km, and its frame is one beat of
        zeros."""
        code = self.code
        refused = kind in REFUSED
        desc = Descriptor(tag=self.next_tag(), slot=slot, seq=seq, code=0, e=0,
                          s=code.km if refused else 0, encode=True)
        if refused:
            info = []
            result = run_encode_job(desc, code, True, info, 1, self.stim.build)
            assert result.completion.status == DESC_INVALID
        else:
            info = [self.rng.randrange(code.q) for _ in range(code.km)]
            result = run_encode_job(desc, code, True, info, build=self.stim.build)
        describe(self.stim, desc, result, f"ring {ring}, {kind}")
        self.stim.post(desc, ring)
        self.frames.append((kind in LATE, "encode", desc, info))
        expect(self.stim, result)

    def send_frames(self, late):
        q = self.code.q
        for is_late, kind, desc, data in self.frames:
            if is_late != late:
                continue
            if kind == "decode":
                self.stim.send(desc, data)
            else:
                encode_frame(self.stim, desc, data, q, None if data else 1)
        self.frames = [entry for entry in self.frames if entry[0] != late]


class HeadMover:
    """Software that takes the records one at a time. It leaves the ring
    full while the late frames run into the internal queue, then frees one
    entry each time the ring is full again or the batch is in, a while
    after. The last records of a batch stay in the ring, so the next batch
    starts on a full ring."""

    def __init__(self, stim):
        self.stim = stim
        self.freed = 0

    def run(self, jobs, target):
        stim = self.stim
        stim.cmd("wait_cpl", min(self.freed + CPL_SIZE - 1, target))
        stim.cmd("wait", LATE_WAIT)
        jobs.send_frames(late=True)
        stim.cmd("wait", FULL_WAIT)
        while self.freed < target - (CPL_SIZE - 1):
            stim.cmd("wait_cpl", min(self.freed + CPL_SIZE - 1, target))
            stim.cmd("wait", HEAD_STEP)
            self.freed += 1
            stim.wr(ring_reg(CPL_RING, RING_HEAD), self.freed % CPL_SIZE)
        stim.cmd("wait_cpl", target)


# =============================================================================
# Records in completion order behind a full completion ring
# =============================================================================

def test_cpl_order_full(stim):
    stim.cpl_size = CPL_SIZE
    stim.setup_codes("gf4_z8_mb1")
    stim.wr(REG_FRAME_TIMEOUT, TIMEOUT if stim.build.has_enc else MIN_TIMEOUT)
    jobs = OrderJobs(stim, 0x0DE5, 0x0DE00000)
    head = HeadMover(stim)
    rings = [URGENT, NORMAL, BACKGROUND]

    # A class above another preempts its loaded jobs in the minimum build,
    # so there every job goes on the normal ring
    plans = DEFAULT_PLANS if stim.build.has_enc else MIN_PLANS
    for batch, (decodes, encodes) in enumerate(plans):
        seq = batch + 1
        stim.comment(f"batch {batch}: every job posted while fetching is off, frames queued "
                     f"together, sink ready {SINK} %")
        stim.wr(REG_CTRL, 0)
        for number in range(8):
            ring = rings[number % 3] if stim.build.has_enc else NORMAL
            jobs.decode(number, seq, ring, decodes.get(number, "ok"), cap=1 + 5 * (number % 2))
            if stim.build.has_enc:
                jobs.encode(8 + number, seq, rings[(number + 1) % 3],
                            encodes.get(number, "ok"))
        stim.cmd("sink", SINK)
        jobs.send_frames(late=False)
        stim.wr(REG_CTRL, 1)
        head.run(jobs, stim.jobs)
        stim.cmd("sink", 100)

    if stim.build.has_enc:
        stim.cmd("expect_held", 12, 1, 1, 1)
    else:
        stim.cmd("expect_held", 6, 1, 0, 1)
    stim.check_counters()


ORDER_TESTS = {
    "cpl_order_full": test_cpl_order_full,
}
