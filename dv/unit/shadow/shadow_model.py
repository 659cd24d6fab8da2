"""Reference model of the shadow-state bank."""

from word_code import WordCode

SLICE_W = 64
ARRAY_MAX_BITS = 4096


class SnapshotLayout:
    """Slices of a snapshot and where their codewords sit in a ring row."""

    def __init__(self, state_w, window):
        self.state_w = state_w
        self.slices = []
        low = 0
        code_low = 0
        while low < state_w:
            code = WordCode(min(SLICE_W, state_w - low))
            self.slices.append((low, code_low, code))
            low += code.width
            code_low += code.code_w
        self.stored_w = code_low
        self.banks = -(-self.stored_w * window // ARRAY_MAX_BITS)
        self.bank_w = -(-self.stored_w // self.banks)

    def encode(self, state):
        row = 0
        for low, code_low, code in self.slices:
            row |= code.encode((state >> low) & ((1 << code.width) - 1)) << code_low
        return row

    def codeword(self, row, index):
        _, code_low, code = self.slices[index]
        return (row >> code_low) & ((1 << code.code_w) - 1)

    def raw(self, row):
        state = 0
        for index, (low, _, code) in enumerate(self.slices):
            state |= (self.codeword(row, index) & ((1 << code.width) - 1)) << low
        return state

    def syndromes(self, row):
        return [code.syndrome(self.codeword(row, index)) for index, (_, _, code) in enumerate(self.slices)]

    def repair(self, row, syndromes):
        state = self.raw(row)
        for (low, _, code), syndrome in zip(self.slices, syndromes):
            flip, _, _ = code.classify(syndrome)
            state ^= flip << low
        return state

    def classes(self, syndromes):
        """Whether some slice holds a single and whether some slice holds a double."""
        single = double = False
        for (_, _, code), syndrome in zip(self.slices, syndromes):
            _, one, two = code.classify(syndrome)
            single |= one
            double |= two
        return single, double

    def lowest_double(self, syndromes):
        """Index of the lowest slice that holds a double, 0 if none does."""
        for index, ((_, _, code), syndrome) in enumerate(zip(self.slices, syndromes)):
            if code.classify(syndrome)[2]:
                return index
        return 0

    def checks(self, state):
        """Check bits of every slice of a state, lowest slice first."""
        return [code.check((state >> low) & ((1 << code.width) - 1)) for low, _, code in self.slices]

    def repaired_checks(self, row, syndromes):
        """Check bits of each slice as a re-strobe corrects it; a double keeps its stored ones."""
        checks = []
        for index, ((_, _, code), syndrome) in enumerate(zip(self.slices, syndromes)):
            stored = self.codeword(row, index)
            flip, _, two = code.classify(syndrome)
            data = (stored & ((1 << code.width) - 1)) ^ flip
            checks.append(stored >> code.width if two else code.check(data))
        return checks

    def needs_restrobe(self, syndromes):
        """Whether some slice holds a data-bit single or a double.

        A single that names a check bit leaves the restored state right."""
        for (_, _, code), syndrome in zip(self.slices, syndromes):
            flip, _, two = code.classify(syndrome)
            if flip or two:
                return True
        return False

    def data_bit(self, index, bit):
        return self.slices[index][1] + bit

    def check_bit(self, index, bit):
        _, code_low, code = self.slices[index]
        return code_low + code.width + bit

    def bank_of(self, position):
        return position // self.bank_w, position % self.bank_w


class Expected:
    __slots__ = ("valid", "state", "restrobe", "corrected", "double", "double_slice", "restore_fail")

    def __init__(self, valid, state, restrobe, corrected, double, double_slice, restore_fail):
        self.valid = valid
        self.state = state
        self.restrobe = restrobe
        self.corrected = corrected
        self.double = double
        self.double_slice = double_slice
        self.restore_fail = restore_fail


class ShadowModel:
    """Ring rows as stored, with the slot pointer and the check of the last restore."""

    def __init__(self, state_w, window, fence=False):
        self.window = window
        self.fence = fence
        self.layout = SnapshotLayout(state_w, window)
        # The ring has no reset, so its rows outlive every model reset
        self.ring = [None] * window
        self.ring_cycle = [None] * window
        self.epoch = 0
        self.reset()

    def reset(self):
        self.cycle = 0
        self.slot = 0
        self.pending = None
        self.restored_checks = None
        self.restore_fail = False

    def reset_edge(self):
        """A clock edge under reset, which writes an all-zero snapshot unless it re-strobes."""
        if not (self.pending and self.pending[2]):
            self.ring[self.slot] = self.layout.encode(0)
            self.ring_cycle[self.slot] = None
        self.epoch += 1
        self.reset()

    def reach(self):
        """Largest distance whose target cycle is after the last reset."""
        return min(self.window, self.cycle)

    def target_slot(self, distance):
        return (self.slot - distance) % self.window

    def target_is_current(self, distance):
        """Whether the target slot still holds the snapshot of cycle - distance."""
        return self.ring_cycle[self.target_slot(distance)] == (self.epoch, self.cycle - distance)

    def flip(self, slot, positions):
        assert self.ring[slot] is not None, f"slot {slot} was never written"
        for position in positions:
            self.ring[slot] ^= 1 << position

    def expect(self, state, rollback):
        """Outputs of the current cycle for the given input."""
        pending = self.pending
        restrobe = pending is not None and pending[2] and rollback is None
        single, double = self.layout.classes(pending[1]) if pending else (False, False)
        double_slice = self.layout.lowest_double(pending[1]) if pending else 0
        restore = None
        if rollback == 0:
            restore = state
        elif rollback is not None:
            row = self.ring[self.target_slot(rollback)]
            assert row is not None, f"distance {rollback} reaches a slot never written"
            restore = self.layout.raw(row)
        elif restrobe:
            restore = self.layout.repair(self.ring[pending[0]], pending[1])
        return Expected(
            rollback is not None or restrobe, restore, restrobe, single, double, double_slice, self.restore_fail
        )

    def step(self, state, rollback):
        """The clock edge at the end of the cycle."""
        expected = self.expect(state, rollback)
        # Register the check of the presented state, so it shows a cycle later
        self.restore_fail = self.restored_checks is not None and self.layout.checks(state) != self.restored_checks
        self.restored_checks = None
        if rollback and not self.fence:
            self.restored_checks = self.layout.checks(expected.state)
        elif expected.restrobe:
            self.restored_checks = self.layout.repaired_checks(self.ring[self.pending[0]], self.pending[1])
        self.pending = None
        if rollback and not self.fence:
            slot = self.target_slot(rollback)
            syndromes = self.layout.syndromes(self.ring[slot])
            self.pending = (slot, syndromes, self.layout.needs_restrobe(syndromes))
        if not expected.valid:
            self.ring[self.slot] = self.layout.encode(state)
            self.ring_cycle[self.slot] = (self.epoch, self.cycle)
        self.slot = (self.slot + 1) % self.window
        self.cycle += 1
        return expected
