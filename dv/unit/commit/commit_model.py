"""Transaction-level model of the commit buffer, cycle by cycle."""

from collections import deque

ISSUED_MAX = 255


class Entry:
    def __init__(self, payload, cycle):
        self.payload = payload
        self.cycle = cycle
        self.shown = False
        self.bad = False
        self.field_bad = False


class CommitModel:
    """Predicts every core-side ready and egress presentation.

    The rules come from the specification of the commit boundary: an entry
    taken in cycle h may go out from h + N, its first eligible cycle is gated
    by a broadcast of distance N, a rollback of C in cycle k drops the entries
    of cycles k - C .. k - 1, the first W beat of a burst waits for its AW, and
    the safe state keeps only what is already presented and pads every begun
    burst with empty beats.

    Held-data protection: an AW or AR entry marked bad is never presented, a
    bad W beat leaves with no strobes and, when its strobe and WLAST codeword
    is bad, with WLAST counted from the burst length. Each bad entry is found
    in every cycle in which it is the committed, unpresented head outside the
    safe state, and a bad burst length while its burst is the oldest begun.
    """

    def __init__(self, window, depth, data_w):
        self.window = window
        self.depth = depth
        self.data_w = data_w
        self.reset()

    def reset(self):
        self.queues = {name: deque() for name in ("aw", "w", "ar")}
        self.lengths = deque()
        self.length_bad = deque()
        self.bursts_presented = 0
        self.w_started = 0
        self.w_open = False
        self.beat = 0
        self.write_issued = 0
        self.read_issued = 0
        self.ready = {name: False for name in ("aw", "w", "ar")}
        self.latencies = {name: [] for name in ("aw", "w", "ar")}
        self.sent = {name: [] for name in ("aw", "w", "ar")}
        self.pads = 0

    def idle(self):
        return (not any(self.queues.values()) and not self.lengths
                and self.write_issued == 0 and self.read_issued == 0)

    def _eligible(self, entry, cycle, gate):
        if entry.cycle + self.window < cycle:
            return True
        return entry.cycle + self.window == cycle and not gate

    def _address(self, name, cycle, gate, safe, room):
        queue = self.queues[name]
        if not queue:
            return None
        head = queue[0]
        if head.shown:
            return head.payload
        if safe or not room:
            return None
        if self._eligible(head, cycle, gate) and not head.bad:
            return head.payload
        return None

    def _counted_last(self, aw):
        length = self.lengths[0] if self.lengths else aw[2]
        return int(self.beat == length)

    def _beat(self, entry, aw):
        if not entry.bad:
            return entry.payload
        data, _, last = entry.payload
        if entry.field_bad:
            last = self._counted_last(aw)
        return (data, 0, last)

    def _fault(self, cycle, gate, safe):
        found = bool(self.length_bad) and self.length_bad[0]
        if safe:
            return found
        for queue in self.queues.values():
            if queue and queue[0].bad and not queue[0].shown:
                found |= self._eligible(queue[0], cycle, gate)
        return found

    def expect(self, cycle, rollback, distance, safe):
        """Egress presentations of this cycle: payload tuples or None."""
        gate = rollback and distance == self.window
        aw = self._address(
            "aw", cycle, gate, safe,
            len(self.lengths) < self.depth and self.write_issued < ISSUED_MAX)
        ar = self._address("ar", cycle, gate, safe, self.read_issued < ISSUED_MAX)
        aw_new = aw is not None and not self.queues["aw"][0].shown

        w = None
        pad = False
        queue = self.queues["w"]
        if queue and queue[0].shown:
            w = self._beat(queue[0], aw)
        elif safe:
            if self.lengths:
                pad = True
                w = (0, 0, int(self.beat == self.lengths[0]))
        elif queue and self._eligible(queue[0], cycle, gate):
            if self.w_open or self.bursts_presented + int(aw_new) > self.w_started:
                w = self._beat(queue[0], aw)
        return {"aw": aw, "w": w, "ar": ar, "aw_new": aw_new, "pad": pad,
                "fault": self._fault(cycle, gate, safe)}

    def update(self, cycle, expected, pushes, egress_ready, rollback, distance, safe,
               b_done, r_done):
        """Apply the handshakes of this cycle.

        pushes maps a channel to the payload the core offered (or None), and
        only offers that met a ready are taken here.
        """
        # Egress address channels
        for name in ("aw", "ar"):
            if expected[name] is None:
                continue
            queue = self.queues[name]
            head = queue[0]
            if not head.shown:
                if name == "aw":
                    self.lengths.append(head.payload[2])
                    self.length_bad.append(False)
                    self.bursts_presented += 1
                    self.write_issued += 1
                else:
                    self.read_issued += 1
            if egress_ready[name]:
                queue.popleft()
                self.latencies[name].append(cycle - head.cycle)
                self.sent[name].append(head.payload)
            else:
                head.shown = True

        # Egress W channel
        if expected["w"] is not None:
            if not self.w_open:
                self.w_started += 1
            queue = self.queues["w"]
            if egress_ready["w"]:
                if expected["pad"]:
                    self.pads += 1
                else:
                    head = queue.popleft()
                    self.latencies["w"].append(cycle - head.cycle)
                    self.sent["w"].append(expected["w"])
                if expected["w"][2]:
                    self.lengths.popleft()
                    self.length_bad.popleft()
                    self.beat = 0
                    self.w_open = False
                else:
                    self.beat += 1
                    self.w_open = True
            else:
                self.w_open = True
                if not expected["pad"]:
                    queue[0].shown = True

        # Responses seen on the egress
        if b_done:
            assert self.write_issued > 0, "B response with no write outstanding"
            self.write_issued -= 1
        if r_done:
            assert self.read_issued > 0, "last R beat with no read outstanding"
            self.read_issued -= 1

        # Core-side handshakes
        taken = {}
        for name in ("aw", "w", "ar"):
            payload = pushes[name]
            taken[name] = payload is not None and self.ready[name] and not rollback and not safe
            if taken[name]:
                self.queues[name].append(Entry(payload, cycle))

        # Squash the discarded cycles
        if rollback:
            for name in ("aw", "w", "ar"):
                queue = self.queues[name]
                while queue and queue[-1].cycle >= cycle - distance:
                    entry = queue.pop()
                    assert not entry.shown, f"{name} entry of cycle {entry.cycle} presented, then squashed"

        # Drop what was not presented
        if safe:
            for name in ("aw", "w", "ar"):
                queue = self.queues[name]
                if queue and queue[0].shown:
                    head = queue.popleft()
                    queue.clear()
                    queue.append(head)
                else:
                    queue.clear()

        for name in ("aw", "w", "ar"):
            self.ready[name] = not safe and len(self.queues[name]) < self.depth
        return taken
