"""Hsiao (72,64) single-error-correcting, double-error-detecting code."""

from itertools import combinations

DATA_W = 64
CHECK_W = 8
CODE_W = DATA_W + CHECK_W
DATA_MASK = (1 << DATA_W) - 1


def _columns():
    """Data columns: every weight-3 pattern, then the first weight-5 ones.

    Patterns of one weight are taken in increasing numeric order.
    """
    picked = []
    for weight in (3, 5):
        patterns = sorted(
            sum(1 << bit for bit in bits) for bits in combinations(range(CHECK_W), weight)
        )
        picked.extend(patterns)
    return picked[:DATA_W]


COLUMNS = _columns()
COLUMN_TO_BIT = {column: bit for bit, column in enumerate(COLUMNS)}


def check_bits(data):
    check = 0
    for bit in range(DATA_W):
        if (data >> bit) & 1:
            check ^= COLUMNS[bit]
    return check


def encode(data):
    data &= DATA_MASK
    return (check_bits(data) << DATA_W) | data


def syndrome_of(code):
    return (code >> DATA_W) ^ check_bits(code & DATA_MASK)


def syndrome_of_flip(flip):
    """Syndrome that an error pattern gives on any codeword (the code is linear)."""
    return syndrome_of(flip)


class Decoded:
    __slots__ = ("syndrome", "single", "double", "data")

    def __init__(self, syndrome, single, double, data):
        self.syndrome = syndrome
        self.single = single
        self.double = double
        self.data = data

    @property
    def error(self):
        return self.syndrome != 0


def decode(code):
    data = code & DATA_MASK
    syndrome = syndrome_of(code)
    if syndrome == 0:
        return Decoded(0, False, False, data)
    if syndrome in COLUMN_TO_BIT:
        return Decoded(syndrome, True, False, data ^ (1 << COLUMN_TO_BIT[syndrome]))
    if bin(syndrome).count("1") == 1:
        return Decoded(syndrome, True, False, data)
    return Decoded(syndrome, False, True, data)


def self_check():
    """Every single error corrects and every double error is flagged."""
    assert len(set(COLUMNS)) == DATA_W
    assert all(bin(column).count("1") in (3, 5) for column in COLUMNS)
    base = encode(0x0123456789ABCDEF)
    for bit in range(CODE_W):
        result = decode(base ^ (1 << bit))
        assert result.single and not result.double and result.data == base & DATA_MASK
    for first, second in combinations(range(CODE_W), 2):
        result = decode(base ^ (1 << first) ^ (1 << second))
        assert result.double and not result.single


if __name__ == "__main__":
    self_check()
    print("secded model: 72 single and 2556 double patterns behave")
