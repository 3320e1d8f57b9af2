# =============================================================================
# gf.py : GF(4) and GF(32) arithmetic tables
# =============================================================================

POLY = {4: 0b111, 32: 0b100101}
BITS = {4: 2, 32: 5}


class Field:
    """Extension field GF(q) of characteristic two, alpha = x."""

    def __init__(self, q):
        if q not in POLY:
            raise ValueError(f"unsupported field size {q}")
        self.q = q
        self.bits = BITS[q]
        self.exp = []
        self.log = [0] * q
        value = 1
        for k in range(q - 1):
            self.exp.append(value)
            self.log[value] = k
            value <<= 1
            if value & q:
                value ^= POLY[q]
        self.mul_table = [[self._mul(a, b) for b in range(q)] for a in range(q)]
        self.inv_table = [0] + [self.exp[(q - 1 - self.log[a]) % (q - 1)] for a in range(1, q)]

    def _mul(self, a, b):
        if a == 0 or b == 0:
            return 0
        return self.exp[(self.log[a] + self.log[b]) % (self.q - 1)]

    def mul(self, a, b):
        return self.mul_table[a][b]

    def inv(self, a):
        if a == 0:
            raise ZeroDivisionError("inverse of zero")
        return self.inv_table[a]


_FIELDS = {}


def field(q):
    if q not in _FIELDS:
        _FIELDS[q] = Field(q)
    return _FIELDS[q]
