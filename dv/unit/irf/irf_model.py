"""Reference model of the integer register file with rollback."""

REG_COUNT = 32


class IrfModel:
    """Keeps every cycle's surviving writes and folds cycles that can no
    longer be discarded into a committed register image."""

    def __init__(self, window):
        self.window = window
        self.reset()

    def reset(self):
        self.cycle = 0
        self.committed = [0] * REG_COUNT
        self.retired = set()
        # cycle -> list of (address, data) in port order, absent when discarded
        self.pending = {}
        self.start_images = {}
        # Reported repairs as (cycles to landing, target)
        self.repairs = []

    def read(self, address):
        """Value at the start of the current cycle."""
        for cycle in range(self.cycle - 1, self.cycle - self.window - 1, -1):
            for write_address, data in reversed(self.pending.get(cycle, [])):
                if write_address == address:
                    return data
        return self.committed[address]

    def image(self):
        return [self.read(address) for address in range(REG_COUNT)]

    def source(self, address):
        """Where a read of the current cycle finds its word: ("entry",
        cycle, index) for a pending write, ("file", address) otherwise."""
        for cycle in range(self.cycle - 1, self.cycle - self.window - 1, -1):
            writes = self.pending.get(cycle, [])
            for index in range(len(writes) - 1, -1, -1):
                if writes[index][0] == address:
                    return ("entry", cycle, index)
        return ("file", address)

    def report_repair(self, address):
        """Note a read of this cycle whose data single is reported, so its
        repair lands two cycles later."""
        self.repairs.append((2, self.source(address)))

    def _retire_winner(self, address, rollback):
        """Index of the last retiring write to an address, None if none."""
        winner = None
        if rollback == self.window:
            return None
        for index, (write_address, _) in enumerate(self.pending.get(self.cycle - self.window, [])):
            if write_address == address:
                winner = index
        return winner

    def _entry_cleared(self, cycle, rollback):
        return cycle not in self.pending or (rollback is not None and cycle >= self.cycle - rollback)

    def repair_written(self, rollback=None):
        """Whether a reported repair lands in the current cycle."""
        return any(left == 0 and self._lands(target, rollback) for left, target in self.repairs)

    def _lands(self, target, rollback):
        if target is None:
            return False
        if target[0] == "file":
            return self._retire_winner(target[1], rollback) is None
        _, cycle, index = target
        if cycle == self.cycle - self.window:
            return self._retire_winner(self.pending[cycle][index][0], rollback) == index
        return not self._entry_cleared(cycle, rollback)

    def _follow(self, target, rollback):
        """Target of a repair after the edge that ends the current cycle."""
        if target is None:
            return None
        if target[0] == "file":
            return None if self._retire_winner(target[1], rollback) is not None else target
        _, cycle, index = target
        if cycle == self.cycle - self.window:
            address = self.pending[cycle][index][0]
            return ("file", address) if self._retire_winner(address, rollback) == index else None
        return None if self._entry_cleared(cycle, rollback) else target

    def step(self, writes, hold=False, rollback=None):
        """Close the current cycle. writes holds (address, data) in port
        order, rollback is a distance or None."""
        self.start_images[self.cycle] = self.image()
        self.start_images.pop(self.cycle - self.window - 2, None)

        # Follow the repair target across the edge
        self.repairs = [
            (left - 1, self._follow(target, rollback)) for left, target in self.repairs if left > 0
        ]

        if rollback is not None:
            assert 0 <= rollback <= self.window, rollback
            for cycle in range(self.cycle - rollback, self.cycle):
                self.pending.pop(cycle, None)
        elif not hold and writes:
            self.pending[self.cycle] = list(writes)

        # Fold the cycle that leaves the window
        leaving = self.cycle - self.window
        for address, data in self.pending.pop(leaving, []):
            self.committed[address] = data
            self.retired.add(address)

        self.cycle += 1

    def image_at(self, cycle):
        """Register image seen at the start of an earlier cycle."""
        return self.start_images[cycle]


# Check bits of covered stored words, written from the code definitions
TCM_DATA_W = 64
TCM_CHECK_W = 8


def _hsiao_columns():
    columns = []
    for weight in (3, 5):
        for pattern in range(1 << TCM_CHECK_W):
            if bin(pattern).count("1") == weight:
                columns.append(pattern)
    return columns[:TCM_DATA_W]


HSIAO_COLUMNS = _hsiao_columns()


def hamming_bits(width):
    """Hamming check bits of the extended code on a field of this width."""
    bits = 0
    for r in range(11, 0, -1):
        if (1 << r) >= width + r + 1:
            bits = r
    return bits


def hamming_position(index):
    """Position of data bit index, skipping the powers of two."""
    position = 2
    for _ in range(index + 1):
        position += 1
        if position & (position - 1) == 0:
            position += 1
    return position


def check_width(width):
    return TCM_CHECK_W if width == TCM_DATA_W else hamming_bits(width) + 1


def check_bits(data, width):
    """Check bits of a stored word: the (72,64) code on 64 bits and the
    extended Hamming code otherwise."""
    if width == TCM_DATA_W:
        check = 0
        for index, column in enumerate(HSIAO_COLUMNS):
            if data >> index & 1:
                check ^= column
        return check
    hamming = 0
    for index in range(width):
        if data >> index & 1:
            hamming ^= hamming_position(index)
    parity = (bin(data).count("1") + bin(hamming).count("1")) & 1
    return parity << hamming_bits(width) | hamming


def tag_code(valid, tag, tag_w=5):
    """Stored valid and tag of a ring entry, {check, valid, tag}."""
    if not valid:
        return 0
    field = 1 << tag_w | tag
    return check_bits(field, tag_w + 1) << (tag_w + 1) | field
