"""Check-bit codes of covered stored words."""

SECDED_W = 64


def parity(value):
    return bin(value).count("1") & 1


def _hsiao_columns():
    columns = [pattern for pattern in range(256) if bin(pattern).count("1") == 3]
    columns += [pattern for pattern in range(256) if bin(pattern).count("1") == 5][:8]
    return columns[:SECDED_W]


HSIAO = _hsiao_columns()


class WordCode:
    """The (72,64) code on 64-bit words, the extended Hamming code on any other width."""

    def __init__(self, width):
        self.width = width
        self.secded = width == SECDED_W
        if self.secded:
            self.columns = HSIAO
            self.check_w = 8
        else:
            hamming = 1
            while (1 << hamming) < width + hamming + 1:
                hamming += 1
            self.check_w = hamming + 1
            self.columns = []
            position = 3
            while len(self.columns) < width:
                if position & (position - 1):
                    self.columns.append(position)
                position += 1
        self.to_bit = {column: bit for bit, column in enumerate(self.columns)}
        self.code_w = width + self.check_w

    def _columns_of(self, data):
        check = 0
        for bit, column in enumerate(self.columns):
            if (data >> bit) & 1:
                check ^= column
        return check

    def check(self, data):
        low = self._columns_of(data)
        if self.secded:
            return low
        top = self.check_w - 1
        return (parity(data) ^ parity(low)) << top | low

    def encode(self, data):
        return self.check(data) << self.width | data

    def syndrome(self, code):
        data = code & ((1 << self.width) - 1)
        check = code >> self.width
        if self.secded:
            return check ^ self._columns_of(data)
        top = self.check_w - 1
        low = (check ^ self._columns_of(data)) & ((1 << top) - 1)
        return parity(code) << top | low

    def classify(self, syndrome):
        """Return (data flip mask, single, double) for a syndrome."""
        if syndrome == 0:
            return 0, False, False
        if self.secded:
            if syndrome in self.to_bit:
                return 1 << self.to_bit[syndrome], True, False
            if bin(syndrome).count("1") == 1:
                return 0, True, False
            return 0, False, True
        top = self.check_w - 1
        low = syndrome & ((1 << top) - 1)
        if not syndrome >> top:
            return 0, False, True
        if low == 0 or bin(low).count("1") == 1:
            return 0, True, False
        if low in self.to_bit:
            return 1 << self.to_bit[low], True, False
        return 0, False, True
