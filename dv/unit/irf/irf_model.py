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
        # cycle -> list of (address, data) in port order, absent when discarded
        self.pending = {}
        self.start_images = {}

    def read(self, address):
        """Value at the start of the current cycle."""
        for cycle in range(self.cycle - 1, self.cycle - self.window - 1, -1):
            for write_address, data in reversed(self.pending.get(cycle, [])):
                if write_address == address:
                    return data
        return self.committed[address]

    def image(self):
        return [self.read(address) for address in range(REG_COUNT)]

    def step(self, writes, hold=False, rollback=None):
        """Close the current cycle. writes holds (address, data) in port
        order, rollback is a distance or None."""
        self.start_images[self.cycle] = self.image()
        self.start_images.pop(self.cycle - self.window - 2, None)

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

        self.cycle += 1

    def image_at(self, cycle):
        """Register image seen at the start of an earlier cycle."""
        return self.start_images[cycle]
