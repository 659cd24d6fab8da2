"""Reference model of the scrub walker."""

REG_COUNT = 32
CSR_COUNT = 64
WORDS = REG_COUNT + CSR_COUNT
SWEEP_MASK = 0xFFFF


class ScrubModel:
    def __init__(self):
        self.reset()

    def reset(self):
        self.count = 0
        self.index = 0
        self.sweeps = 0

    def step_now(self, interval):
        """Whether the walker reads a word in this cycle."""
        return interval != 0 and self.count >= interval

    def target(self, interval):
        """(register-file address, control-file address) read in this cycle, None where idle."""
        if not self.step_now(interval):
            return None, None
        if self.index < REG_COUNT:
            return self.index, None
        return None, self.index - REG_COUNT

    def step(self, interval):
        """The clock edge at the end of the cycle."""
        stepped = self.step_now(interval)
        if interval == 0:
            self.count = 0
        elif stepped:
            self.count = 1
        else:
            self.count += 1
        if stepped:
            self.index += 1
            if self.index == WORDS:
                self.index = 0
                self.sweeps = (self.sweeps + 1) & SWEEP_MASK
        return stepped
