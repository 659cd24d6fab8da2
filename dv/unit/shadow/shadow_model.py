"""Reference model of the shadow-state bank."""


class ShadowModel:
    """Remembers the state presented in each cycle since reset."""

    def __init__(self, window):
        self.window = window
        self.reset()

    def reset(self):
        self.cycle = 0
        self.history = {}

    def reach(self):
        """Largest distance whose target cycle has a snapshot."""
        return min(self.window, self.cycle)

    def restore(self, state, distance):
        """State that a rollback of distance in the current cycle restores."""
        assert 0 <= distance <= self.reach(), distance
        if distance == 0:
            return state
        return self.history[self.cycle - distance]

    def step(self, state):
        self.history[self.cycle] = state
        self.history.pop(self.cycle - self.window - 1, None)
        self.cycle += 1
