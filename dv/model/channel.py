# =============================================================================
# channel.py : AWGN frames and cost quantization
# =============================================================================

import numpy as np

from .ratematch import frame_positions

# Costs are -log-likelihood differences in nats times COST_SCALE, rounded and
# saturated at 255.
COST_SCALE = 4.0


def constellation(q):
    """QPSK for GF(4) (bit 0 on I, bit 1 on Q); GF(32) as five BPSK dimensions."""
    bits = {4: 2, 32: 5}[q]
    points = np.array([[1.0 - 2.0 * ((a >> i) & 1) for i in range(bits)] for a in range(q)])
    return points / np.sqrt(bits)


def awgn_costs(q, symbols, es_n0_db, rng):
    points = constellation(q)
    n0 = 10.0 ** (-es_n0_db / 10.0)
    tx = points[np.asarray(symbols)]
    rx = tx + rng.normal(scale=np.sqrt(n0 / 2.0), size=tx.shape)
    dist = ((rx[:, None, :] - points[None, :, :]) ** 2).sum(axis=2) / n0
    dist -= dist.min(axis=1, keepdims=True)
    costs = np.minimum(np.rint(dist * COST_SCALE), 255).astype(int)
    return [list(map(int, row)) for row in costs]


def ideal_costs(q, symbols, margin=40):
    return [[0 if a == s else margin for a in range(q)] for s in symbols]


def make_frame(code, word, e, k0, s, p, es_n0_db=None, rng=None, margin=40):
    """Frame of E cost vectors for a mother codeword; noiseless when es_n0_db is None."""
    positions = frame_positions(code, e, k0, s, p)
    symbols = [word[n] for n in positions]
    if es_n0_db is None:
        return ideal_costs(code.q, symbols, margin)
    return awgn_costs(code.q, symbols, es_n0_db, rng)
