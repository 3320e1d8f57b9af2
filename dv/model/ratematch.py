# =============================================================================
# ratematch.py : circular-buffer rate recovery
# =============================================================================

from .checknode import COST_MAX, normalize


def buffer_length(code, s, p):
    return code.n - s - p


def buffer_position(code, s, p, b):
    n = p + b
    if n >= code.km - s:
        n += s
    return n


def frame_positions(code, e, k0, s, p):
    length = buffer_length(code, s, p)
    return [buffer_position(code, s, p, (k0 + f) % length) for f in range(e)]


def symbol(costs):
    """Stored form (z, costs) of a normalized cost vector."""
    return (costs.index(0), costs)


def recover(code, frame, k0, s, p):
    """Mother-code APP vectors from a frame of cost vectors."""
    q = code.q
    zero = [0] * q
    certain = [0] + [COST_MAX] * (q - 1)
    acc = [None] * code.n
    for n, vec in zip(frame_positions(code, len(frame), k0, s, p), frame):
        v = normalize(list(vec))
        if acc[n] is None:
            acc[n] = v
        else:
            acc[n] = normalize([a + b for a, b in zip(acc[n], v)])
    app = []
    for n in range(code.n):
        if code.km - s <= n < code.km:
            app.append(symbol(list(certain)))
        elif acc[n] is None:
            app.append(symbol(list(zero)))
        else:
            app.append(symbol(acc[n]))
    return app
