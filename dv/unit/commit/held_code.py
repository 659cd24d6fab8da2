"""Check-bit codes and entry layouts of the boundary buffers, written from the specification."""


def parity(value):
    return bin(value).count("1") & 1


def ecc_check_w(width):
    """Check bits of the extended Hamming code over a field of width bits."""
    hamming = 1
    while (1 << hamming) < width + hamming + 1:
        hamming += 1
    return hamming + 1


def ecc_positions(width):
    """Hamming position of each data bit: the positions from 3 that are not powers of two."""
    positions = []
    position = 3
    while len(positions) < width:
        if position & (position - 1):
            positions.append(position)
        position += 1
    return positions


def ecc_check(data, width):
    hamming = 0
    for index, position in enumerate(ecc_positions(width)):
        if (data >> index) & 1:
            hamming ^= position
    top = ecc_check_w(width) - 1
    return (parity(data) ^ parity(hamming)) << top | hamming


def hsiao_columns():
    """Columns of the (72,64) code: weight-three patterns, then the first eight of weight five."""
    columns = [pattern for pattern in range(256) if bin(pattern).count("1") == 3]
    columns += [pattern for pattern in range(256) if bin(pattern).count("1") == 5][:8]
    return columns


HSIAO = hsiao_columns()


def lane_check(data):
    check = 0
    for index in range(64):
        if (data >> index) & 1:
            check ^= HSIAO[index]
    return check


class Layout:
    """One stored entry: lanes of 64 data bits, then named fields, then check bits.

    fields lists (name, width) from bit 0 up, directly above the lane data.
    """

    def __init__(self, lanes, fields):
        self.lanes = lanes
        self.fields = fields
        self.field_w = sum(width for _, width in fields)
        self.width = 64 * lanes + self.field_w
        self.field_check_w = ecc_check_w(self.field_w)
        self.field_check_lsb = self.width + 8 * lanes
        self.store_w = self.field_check_lsb + self.field_check_w
        self.ranges = {}
        lsb = 0
        for lane in range(lanes):
            self.ranges[f"lane{lane}"] = (lsb, 64)
            lsb += 64
        for name, width in fields:
            self.ranges[name] = (lsb, width)
            lsb += width
        for lane in range(lanes):
            self.ranges[f"lane{lane}_check"] = (self.width + 8 * lane, 8)
        self.ranges["check"] = (self.field_check_lsb, self.field_check_w)

    def pack(self, values):
        """Stored word from a dict of field values, with lane data under 'data'."""
        word = values.get("data", 0) if self.lanes else 0
        for name, width in self.fields:
            lsb = self.ranges[name][0]
            word |= (values[name] & ((1 << width) - 1)) << lsb
        lane_w = 64 * self.lanes
        for lane in range(self.lanes):
            word |= lane_check((word >> (64 * lane)) & ((1 << 64) - 1)) << (self.width + 8 * lane)
        fields = (word >> lane_w) & ((1 << self.field_w) - 1)
        word |= ecc_check(fields, self.field_w) << self.field_check_lsb
        return word

    def unpack(self, word):
        values = {}
        if self.lanes:
            values["data"] = word & ((1 << (64 * self.lanes)) - 1)
        for name, width in self.fields:
            lsb = self.ranges[name][0]
            values[name] = (word >> lsb) & ((1 << width) - 1)
        return values

    def codeword_of(self, name):
        """The codeword a class of bits belongs to: a lane number or 'fields'."""
        if name.startswith("lane"):
            return int(name[4:].split("_")[0])
        return "fields"

    def classes(self):
        return list(self.ranges)

    def bits_of_codeword(self, codeword):
        if codeword == "fields":
            names = [name for name, _ in self.fields] + ["check"]
        else:
            names = [f"lane{codeword}", f"lane{codeword}_check"]
        bits = []
        for name in names:
            lsb, width = self.ranges[name]
            bits.extend(range(lsb, lsb + width))
        return bits

    def one_flip(self, rng, name):
        lsb, width = self.ranges[name]
        return 1 << (lsb + rng.randrange(width))

    def two_flips(self, rng, name):
        """Two flipped bits in the codeword of the named class, one of them in that class."""
        lsb, width = self.ranges[name]
        first = lsb + rng.randrange(width)
        others = [bit for bit in self.bits_of_codeword(self.codeword_of(name)) if bit != first]
        return (1 << first) | (1 << rng.choice(others))


ADDR_FIELDS = [("qos", 4), ("prot", 3), ("cache", 4), ("lock", 1), ("burst", 2), ("size", 3),
               ("len", 8), ("addr", 32), ("id", 4)]
ADDR = Layout(0, ADDR_FIELDS)
LENGTH = Layout(0, [("len", 8)])
B = Layout(0, [("resp", 2), ("id", 4)])
IRQ = Layout(0, [("id", 8)])


def w_layout(data_w):
    return Layout(data_w // 64, [("last", 1), ("strb", data_w // 8)])


def r_layout(data_w):
    return Layout(data_w // 64, [("last", 1), ("resp", 2), ("id", 4)])

