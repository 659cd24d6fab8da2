"""Reference model of the control register file with its write throttle."""

from unit.shadow.word_code import WordCode

CSR_COUNT = 64
CSR_ADDR_W = 6

# A sparse-buffer entry's {valid, tag} codeword, valid on top
TAG_CODE = WordCode(1 + CSR_ADDR_W)


def word_code(width):
    """Code of a control-register word and its check bits."""
    return WordCode(width)


def tag_code(address):
    """The {check, valid, tag} codeword of a live entry."""
    return TAG_CODE.encode(1 << CSR_ADDR_W | address)


class CsrModel:
    """Accepted writes are kept by cycle until the window has passed them.
    A rollback discards the writes of its cycles, and the throttle counts the
    writes that survive."""

    def __init__(self, window, slots):
        self.window = window
        self.slots = slots
        self.reset()

    def reset(self):
        self.cycle = 0
        self.committed = [0] * CSR_COUNT
        self.pending = {}
        self.overflow = False
        self.accepted = []
        self.refused_busy = 0

    def ready(self):
        recent = sum(
            1 for cycle in range(self.cycle - self.window + 1, self.cycle) if cycle in self.pending
        )
        return recent < self.slots

    def read(self, address):
        for cycle in range(self.cycle - 1, self.cycle - self.window - 1, -1):
            write = self.pending.get(cycle)
            if write is not None and write[0] == address:
                return write[1]
        return self.committed[address]

    def image(self):
        return [self.read(address) for address in range(CSR_COUNT)]

    def step(self, valid, grant, address=0, data=0, hold=False, rollback=None):
        """Close the current cycle and return whether a write was taken."""
        taken = False
        accept = valid and grant and not hold and rollback is None
        if rollback is not None:
            assert 0 <= rollback <= self.window, rollback
            for cycle in range(self.cycle - rollback, self.cycle):
                self.pending.pop(cycle, None)
        if accept:
            if self.ready():
                self.pending[self.cycle] = (address, data)
                self.accepted.append(self.cycle)
                taken = True
            else:
                self.overflow = True

        leaving = self.pending.pop(self.cycle - self.window, None)
        if leaving is not None:
            self.committed[leaving[0]] = leaving[1]

        self.cycle += 1
        return taken
