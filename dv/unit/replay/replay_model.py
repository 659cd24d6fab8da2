"""Transaction-level model of one replay log, cycle by cycle."""


class LogModel:
    """Arrivals, presentation, delivery, rewind and free of one stream.

    A delivery counts when the core takes the presented entry in a cycle that
    is neither a broadcast nor held. A rollback of C in cycle k presents again
    the deliveries of cycles k - C .. k - 1, in order, before anything newer.
    A delivery frees its entry when it is N cycles old, unless the broadcast
    of that cycle discards it. An uncorrectable entry is never presented, and
    it is found in every cycle in which it is the entry the log would present,
    outside the safe state.
    """

    def __init__(self, name, window, depth):
        self.name = name
        self.window = window
        self.depth = depth
        self.reset()

    def reset(self):
        self.arrivals = []
        self.arrival_cycle = []
        self.next = 0
        self.freed = 0
        self.recent = []
        self.ready = False
        self.consumed = []
        self.redeliveries = 0
        self.full_cycles = 0
        self.bad = set()

    def held(self):
        return len(self.arrivals) - self.freed

    def pending(self, safe):
        return not safe and self.next < len(self.arrivals)

    def found(self, safe):
        return self.pending(safe) and self.next in self.bad

    def expect(self, safe):
        if not self.pending(safe) or self.next in self.bad:
            return None
        return self.arrivals[self.next]

    def update(self, cycle, presented, core_ready, incoming, rollback, distance, hold, safe):
        """Apply one cycle and return whether an arrival was taken."""
        # Delivery
        if presented is not None and core_ready and not rollback and not hold:
            assert self.arrival_cycle[self.next] < cycle, "entry presented in its arrival cycle"
            self.recent.append((cycle, self.next))
            self.consumed.append((cycle, presented))
            self.next += 1

        # Free the delivery leaving the window
        leaving = [item for item in self.recent if item[0] == cycle - self.window]
        if leaving and not (rollback and distance == self.window):
            assert leaving[0][1] == self.freed
            self.freed += 1
            self.recent.remove(leaving[0])

        # Rewind the discarded deliveries
        if rollback:
            again = [index for delivered, index in self.recent if delivered >= cycle - distance]
            if again:
                self.next = min(again)
                self.redeliveries += len(again)
            self.recent = [item for item in self.recent if item[0] < cycle - distance]
            self.consumed = [item for item in self.consumed if item[0] < cycle - distance]

        # Arrival
        taken = incoming is not None and self.ready and not safe
        if taken:
            self.arrivals.append(incoming)
            self.arrival_cycle.append(cycle)
        if not self.ready:
            self.full_cycles += 1
        self.ready = safe or self.held() < self.depth
        return taken
